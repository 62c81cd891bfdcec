# Static timing of the routed block at both corners

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

set report $::env(REPORTS_DIR)/route_timing.rpt
file delete $report

# Report setup and hold at every corner
foreach corner $::env(CORNERS) {
  report_checks -corner $corner -path_delay max -group_path_count 5 -digits 1 >> $report
  report_checks -corner $corner -path_delay min -group_path_count 5 -digits 1 >> $report
  set setup [format %.1f [worst_slack -corner $corner -max]]
  set hold [format %.1f [worst_slack -corner $corner -min]]
  puts "summary: $::env(DESIGN_NAME) corner $corner setup $setup hold $hold"
}

# Count the routing violations left by the detailed router
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
set violations 0
if { [file exists $drc_file] } {
  set violations [regexp -all -line {^\s*violation type} [read [open $drc_file]]]
}
set cells [llength [[ord::get_db_block] getInsts]]
puts "summary: $::env(DESIGN_NAME) instances $cells drc $violations"
report_design_area
