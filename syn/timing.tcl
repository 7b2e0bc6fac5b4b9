set design $::env(DESIGN_NAME)
set models $::env(MODEL_DIR)
set children $::env(UNIT_CHILDREN)
set timed_netlist [file join $::env(RESULTS_DIR) 1_3_timed.v]
set partial [file join $::env(REPORTS_DIR) timing_partial.txt]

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
  set sta_recovery_removal_checks_enabled 0
  set reset_ports [get_ports -quiet rst_ni]
  if { [llength $reset_ports] > 0 } {
    set_false_path -from $reset_ports
  }
  write_timing_model -library_name ${design}_${corner} [file join $models ${design}_${corner}.lib]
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
  set summary [format "%s through %d%s" $head [llength $through] $tail]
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

# reset nets stay unbuffered until placement, so only data pins are timed here
set sta_recovery_removal_checks_enabled 0
set reset_ports [get_ports -quiet rst_ni]
if { [llength $reset_ports] > 0 } {
  set_false_path -from $reset_ports
}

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
append head [format " buffers %d" $buffers]
set tail ""
if { [llength $parts] > 0 } {
  set tail " blocks [join $parts {, }]"
}
file delete [file join $::env(REPORTS_DIR) timing_summary.txt]
set handle [open $partial w]
puts $handle "$head\n$tail"
close $handle
