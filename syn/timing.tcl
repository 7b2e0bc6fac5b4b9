set design $::env(DESIGN_NAME)
set models $::env(MODEL_DIR)
set children $::env(UNIT_CHILDREN)
set timed_netlist [file join $::env(RESULTS_DIR) 1_3_timed.v]
set partial [file join $::env(REPORTS_DIR) timing_partial.txt]

# input pins that rst_ni reaches through buffers
proc reset_sinks {} {
  set sinks {}
  set nets [get_nets -quiet rst_ni]
  while { [llength $nets] > 0 } {
    set nets [lassign $nets net]
    foreach pin [get_pins -quiet -of_objects $net] {
      if { [get_property $pin direction] ne "input" } {
        continue
      }
      set cell [get_cells -of_objects $pin]
      if { [get_property [get_lib_cells -of_objects $cell] is_buffer] } {
        lappend nets {*}[get_nets -of_objects [get_pins -of_objects $cell -filter "direction == output"]]
      } else {
        lappend sinks $pin
      }
    }
  }
  return $sinks
}

# Recovery and removal are timed on every clear pin. Below lgs_top each unit
# takes rst_ni from a stage flop of lgs_top with the input delay of data, and
# its boundary model keeps the reset checks as setup and hold arcs of rst_ni.
proc constrain_reset { design } {
  global sta_recovery_removal_checks_enabled
  set sta_recovery_removal_checks_enabled 1
  set port [get_ports -quiet rst_ni]
  if { $design ne "lgs_top" || [llength $port] == 0 } {
    return
  }

  # The raw rst_ni of lgs_top is asynchronous and reaches only the clear pins
  # of the synchronizer and of the reset stage flops. It is not timed, because
  # at its release the stage flops and the second synchronizer flop hold zero
  # and the first synchronizer flop resolves in the second.
  set clears {}
  foreach pin [reset_sinks] {
    if { [get_property $pin lib_pin_name] ni {RESETN SETN} } {
      error "rst_ni of $design reaches [get_full_name $pin], which is no clear pin"
    }
    lappend clears $pin
  }
  set_false_path -from $port -to $clears
  return [llength $clears]
}

# Paths of the reset: from rst_ni, and in lgs_top from the stage flops into
# the rst_ni pins of the units.
proc reset_path_args { design children } {
  if { $design ne "lgs_top" } {
    return [list -from [get_ports rst_ni]]
  }
  set pins {}
  foreach cell [get_cells *] {
    if { [lsearch -exact $children [get_property $cell ref_name]] >= 0 } {
      lappend pins {*}[get_pins -of_objects $cell -filter "lib_pin_name == rst_ni"]
    }
  }
  return [list -to $pins]
}

# timing types of the rst_ni arcs in a boundary model
proc model_reset_arcs { model } {
  set arcs {}
  set handle [open $model]
  set pin ""
  while { [gets $handle line] >= 0 } {
    if { [regexp {^\s*(?:pin|bus)\s*\("?([^")]+)"?\)} $line -> pin] } {
      continue
    }
    if { $pin eq "rst_ni" && [regexp {timing_type\s*:\s*(\w+)} $line -> type] } {
      lappend arcs $type
    }
  }
  close $handle
  return [lsort -unique $arcs]
}

# Loads of rst_ni inside the unit. The rst_ni pin of a child whose boundary
# model has no reset arc is no load, because that child clears no flop.
proc reset_loads {} {
  global children models
  set loads 0
  array set clears {}
  foreach pin [reset_sinks] {
    set ref [get_property [get_cells -of_objects $pin] ref_name]
    if { [lsearch -exact $children $ref] >= 0 } {
      if { ![info exists clears($ref)] } {
        set clears($ref) [llength [model_reset_arcs [file join $models ${ref}_WC.lib]]]
      }
      if { $clears($ref) == 0 } {
        continue
      }
    }
    incr loads
  }
  return $loads
}

# The boundary models come from sessions of one corner each, on the netlist as
# the first session repaired it. A fast model written from a two-corner session
# keeps clock-to-output delays near the slow ones, which hides hold failures in
# the parent. The model writer runs two searches per input bit, so the slow
# model leaves the two-corner session as well, which halves its run time on a
# unit with many inputs and gives the same timing tables.
if { [info exists ::env(MODEL_CORNER)] } {
  set corner $::env(MODEL_CORNER)
  read_lef $::env(TECH_LEF)
  read_lef $::env(SC_LEF)
  foreach lef $::env(ADDITIONAL_LEFS) {
    read_lef $lef
  }
  foreach lib $::env(${corner}_LIB_FILES) {
    read_liberty $lib
  }
  read_verilog $timed_netlist
  link_design $design
  read_sdc $::env(SDC_FILE)
  source $::env(PLATFORM_DIR)/setRC.tcl
  constrain_reset $design
  set model [file join $models ${design}_${corner}.lib]
  write_timing_model -library_name ${design}_${corner} $model

  # The model writer turns recovery and removal into setup and hold arcs of
  # rst_ni. A unit whose reset has loads must keep both, or no parent could
  # time its release.
  set reset_arcs [model_reset_arcs $model]
  if { $design ne "lgs_top" && [reset_loads] > 0 } {
    foreach type {setup_rising hold_rising} {
      if { $type ni $reset_arcs } {
        puts "Error: the $corner model of $design has no $type arc on rst_ni"
        exit 1
      }
    }
  }
  if { $corner ne "WC" } {
    exit
  }

  # combinational paths across the boundary, listed from the slow model
  set through {}
  set handle [open [file join $models ${design}_WC.lib]]
  while { [gets $handle line] >= 0 } {
    if { [regexp {^\s*(?:pin|bus)\s*\("?([^")]+)"?\)} $line -> pin] } {
      set output $pin
    } elseif { [regexp {related_pin\s*:\s*"([^"]+)"} $line -> related] } {
      set input $related
    } elseif { [string match "*timing_type : combinational*" $line] } {
      lappend through "$input -> $output"
    }
  }
  close $handle
  set through [lsort -unique $through]
  set handle [open [file join $::env(REPORTS_DIR) through.rpt] w]
  puts $handle [join $through "\n"]
  close $handle

  # summary
  set handle [open $partial]
  lassign [split [read -nonewline $handle] "\n"] head tail
  close $handle
  set arcs [expr {[llength $reset_arcs] > 0 ? [join $reset_arcs ,] : "none"}]
  set summary [format "%s through %d reset_arcs %s%s" $head [llength $through] $arcs $tail]
  puts $summary
  set handle [open [file join $::env(REPORTS_DIR) timing_summary.txt] w]
  puts $handle $summary
  close $handle
  exit
}

# models of an earlier run are not left for the parents
file delete [file join $models ${design}_WC.lib] [file join $models ${design}_BC.lib]

# libraries, the netlist and constraints
read_lef $::env(TECH_LEF)
read_lef $::env(SC_LEF)
foreach lef $::env(ADDITIONAL_LEFS) {
  read_lef $lef
}
define_corners {*}$::env(CORNERS)
foreach corner $::env(CORNERS) {
  foreach lib $::env(${corner}_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
}
set netlist [file join $::env(RESULTS_DIR) 1_2_yosys.v]

# The reader takes no parameters on instances, so the black boxes lose theirs.
# Each distinct set is listed, to be checked against the one the child was run with.
if { [llength $children] > 0 } {
  set handle [open $netlist]
  set text [read $handle]
  close $handle
  set pattern "(\\m(?:[join $children |]))\\s*#\\(\\s*((?:\\.\\w+\\(\[^()\]*\\),?\\s*)*)\\)"
  set sets {}
  foreach {match cell params} [regexp -all -inline $pattern $text] {
    lappend sets "$cell [regsub -all {\s+} $params { }]"
  }
  set handle [open [file join $::env(REPORTS_DIR) blocks.rpt] w]
  puts $handle [join [lsort -unique $sets] "\n"]
  close $handle
  set netlist [file join $::env(RESULTS_DIR) 1_2_yosys_blocks.v]
  set handle [open $netlist w]
  puts -nonewline $handle [regsub -all $pattern $text {\1}]
  close $handle
}
read_verilog $netlist
link_design $design
read_sdc $::env(SDC_FILE)
source $::env(PLATFORM_DIR)/setRC.tcl

# cells, macros and child blocks
set own 0
set macros 0
array set count {}
foreach cell [get_cells -hierarchical *] {
  set ref [get_property $cell ref_name]
  if { [lsearch -exact $children $ref] >= 0 } {
    incr count($ref)
  } elseif { [string match fake* $ref] } {
    incr macros
  } else {
    incr own
  }
}
set total $own
set total_macros $macros
foreach child [array names count] {
  set handle [open [file join $models $child.cells]]
  lassign [read $handle] child_cells child_macros
  close $handle
  incr total [expr {$count($child) * $child_cells}]
  incr total_macros [expr {$count($child) * $child_macros}]
}
set handle [open [file join $models $design.cells] w]
puts $handle "$total $total_macros"
close $handle

set reset_loads [reset_loads]
set stage_clears [constrain_reset $design]

# Synthesis leaves high-fanout nets unbuffered, which alone puts some flops a
# nanosecond behind. Buffer the ports as global placement does, so that a port
# that fans out widely is not left on the parent's driver, then repair slew and
# load as the flow does before placement.
set before [llength [get_cells *]]
buffer_ports
repair_design -pre_placement
set buffers [expr {[llength [get_cells *]] - $before}]

set report [file join $::env(REPORTS_DIR) timing.rpt]
set fields {slew cap input net fanout}

# path detail
report_checks -path_delay max -scenes WC -fields $fields -digits 1 > $report
report_checks -path_delay min -scenes BC -fields $fields -digits 1 >> $report

# worst endpoints
report_checks -path_delay max -scenes WC -group_path_count 20 -endpoint_path_count 1 \
  -format end -digits 1 >> $report
report_checks -path_delay min -scenes BC -group_path_count 20 -endpoint_path_count 1 \
  -format end -digits 1 >> $report

# reset release, worst recovery at each corner and worst removal
set reset_report [file join $::env(REPORTS_DIR) reset.rpt]
set reset_slack {}
if { $reset_loads > 0 } {
  set reset_args [reset_path_args $design $children]
  set handle [open $reset_report w]
  puts $handle "rst_ni loads before buffering $reset_loads"
  if { $stage_clears ne "" } {
    puts $handle "clear pins on the raw rst_ni, not timed $stage_clears"
  }
  close $handle
  foreach {delay scene} {max WC max BC min BC min WC} {
    report_checks {*}$reset_args -path_delay $delay -scenes $scene -fields $fields -digits 1 \
      >> $reset_report
    set worst ""
    foreach end [find_timing_paths {*}$reset_args -path_delay $delay -scenes $scene \
        -sort_by_slack -group_path_count 1 -endpoint_path_count 1] {
      set slack [get_property $end slack]
      if { $worst eq "" || $slack < $worst } {
        set worst $slack
      }
    }
    if { $worst eq "" } {
      puts "Error: no reset path of $design is timed ($delay at $scene)"
      exit 1
    }
    lappend reset_slack $worst
  }
  report_checks {*}$reset_args -path_delay min_max -scenes {WC BC} -group_path_count 20 \
    -endpoint_path_count 1 -format end -digits 1 >> $reset_report
}

# the netlist for the boundary models
write_verilog $timed_netlist

# The parent needs a LEF view only to link. Its size and pin shapes are placeholders.
set handle [open [file join $models $design.lef] w]
puts $handle "VERSION 5.8 ;\nBUSBITCHARS \"\[\]\" ;\nDIVIDERCHAR \"/\" ;\n"
puts $handle "MACRO $design\n  CLASS BLOCK ;\n  ORIGIN 0 0 ;\n  SIZE 100 BY 100 ;"
foreach port [get_ports *] {
  set name [get_full_name $port]
  set direction [string toupper [get_property $port direction]]
  puts $handle "  PIN $name\n    DIRECTION $direction ;\n    USE SIGNAL ;"
  puts $handle "    PORT\n      LAYER M4 ;\n        RECT 0 0 0.024 0.024 ;\n    END\n  END $name"
}
puts $handle "END $design\n\nEND LIBRARY"
close $handle

# summary, completed with the through count by the slow model's session
set setup_wc [sta::worst_slack_scene [sta::find_scene WC] max]
set hold_bc [sta::worst_slack_scene [sta::find_scene BC] min]
set tns_wc [sta::total_negative_slack_scene_cmd [sta::find_scene WC] max]
set parts [lmap child [lsort [array names count]] { format "%s x%d" $child $count($child) }]
set head [format "%s cells %d own %d macros %d" $design $total $own $total_macros]
append head [format " setup_wc %.1f ps tns_wc %.1f ps hold_bc %.1f ps" \
  [expr {$setup_wc * 1e12}] [expr {$tns_wc * 1e12}] [expr {$hold_bc * 1e12}]]
if { [llength $reset_slack] > 0 } {
  lassign $reset_slack recovery_wc recovery_bc removal_bc removal_wc
  append head [format " reset_recovery_wc %.1f ps reset_recovery_bc %.1f ps" \
    $recovery_wc $recovery_bc]
  append head [format " reset_removal_bc %.1f ps reset_removal_wc %.1f ps" \
    $removal_bc $removal_wc]
} else {
  append head " reset unused"
}
append head [format " buffers %d" $buffers]
set tail ""
if { [llength $parts] > 0 } {
  set tail " blocks [join $parts {, }]"
}
file delete [file join $::env(REPORTS_DIR) timing_summary.txt]
set handle [open $partial w]
puts $handle "$head\n$tail"
close $handle
