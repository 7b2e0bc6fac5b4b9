source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef [file join $::env(RESULTS_DIR) 6_final.spef]

# The flow's own figures take the worst over both corners, so each corner is
# reported here on its own.
set handle [open [file join $::env(REPORTS_DIR) 6_corners.rpt] w]
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  puts $handle [format "%s setup_ws %.1f setup_tns %.1f hold_ws %.1f hold_tns %.1f" $corner \
    [expr {[sta::worst_slack_scene $scene max] * 1e12}] \
    [expr {[sta::total_negative_slack_scene_cmd $scene max] * 1e12}] \
    [expr {[sta::worst_slack_scene $scene min] * 1e12}] \
    [expr {[sta::total_negative_slack_scene_cmd $scene min] * 1e12}]]
}

# signal nets that connect two pins or more and have no wire
set unrouted 0
set nets 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [$net getITermCount] + [$net getBTermCount] < 2 } {
    continue
  }
  incr nets
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts $handle "nets $nets unrouted $unrouted"
close $handle
