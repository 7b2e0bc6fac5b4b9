source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# reset nets stay unbuffered until placement, so only data pins are timed here
set sta_recovery_removal_checks_enabled 0
set reset_ports [get_ports -quiet rst_ni]
if { [llength $reset_ports] > 0 } {
  set_false_path -from $reset_ports
}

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

# summary
set setup_wc [sta::worst_slack_scene [sta::find_scene WC] max]
set hold_bc [sta::worst_slack_scene [sta::find_scene BC] min]
set tns_wc [sta::total_negative_slack_scene_cmd [sta::find_scene WC] max]
set cells [llength [get_cells -hierarchical *]]
set summary [format "%s cells %d setup_wc %.1f ps tns_wc %.1f ps hold_bc %.1f ps" \
  $::env(DESIGN_NAME) $cells [expr {$setup_wc * 1e12}] [expr {$tns_wc * 1e12}] [expr {$hold_bc * 1e12}]]
puts $summary
set handle [open [file join $::env(REPORTS_DIR) timing_summary.txt] w]
puts $handle $summary
close $handle
