# Worst slack and total negative slack of setup and hold at each corner,
# after extraction, and the count of signal nets without a routed wire.
set corner_report [open $::env(REPORTS_DIR)/6_corners.rpt w]
puts $corner_report "corner setup_ws hold_ws setup_tns hold_tns"
foreach corner $::env(CORNERS) {
  set setup_ws [worst_slack -corner $corner -max]
  set hold_ws [worst_slack -corner $corner -min]
  set setup_tns [total_negative_slack -corner $corner -max]
  set hold_tns [total_negative_slack -corner $corner -min]
  puts $corner_report [format "%s %.2f %.2f %.2f %.2f" $corner $setup_ws $hold_ws $setup_tns $hold_tns]
}

# UNROUTED NETS
# A net with two or more pins and no wire is unrouted. Power nets are left
# to the grid.
set unrouted 0
set signal_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} continue
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} continue
  incr signal_nets
  if {[$net getWire] eq "NULL"} { incr unrouted }
}
puts $corner_report "signal_nets $signal_nets"
puts $corner_report "unrouted_nets $unrouted"
close $corner_report

# FEED-THROUGH PATHS
# A path from an input port to an output port is timed in a unit run only
# against the two port budgets, so the worst one from a data input and the
# worst one from rst_n at the slow corner are kept for the notes.
set feed_report $::env(REPORTS_DIR)/6_feedthrough.rpt
set feed_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
report_checks -from $feed_inputs -to [all_outputs] -corner WC -path_delay max \
  -format full > $feed_report
report_checks -from [get_ports rst_n] -to [all_outputs] -corner WC -path_delay max \
  -format full >> $feed_report

# RESET PATHS
# rst_n reaches every register with a reset and the gated outputs, so its
# worst setup and hold paths at both corners are kept apart from the
# whole-unit figures.
set reset_report $::env(REPORTS_DIR)/6_reset.rpt
report_checks -from [get_ports rst_n] -corner WC -path_delay max -format full > $reset_report
report_checks -from [get_ports rst_n] -corner BC -path_delay max -format full >> $reset_report
report_checks -from [get_ports rst_n] -corner BC -path_delay min -format full >> $reset_report
report_checks -from [get_ports rst_n] -corner WC -path_delay min -format full >> $reset_report
