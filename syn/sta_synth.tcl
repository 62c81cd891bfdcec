# Static timing of the synthesized netlist

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_2_yosys.v 1_synth.sdc

# Time recovery and removal from rst_n as well. Before placement the port has
# an ideal driver and its net no wire, as every data input has, so the check
# holds the port budget and any logic ahead of the clears and leaves the
# buffer tree to the routed timing.
set sta_recovery_removal_checks_enabled 1

set report $::env(REPORTS_DIR)/synth_timing.rpt
set corner $::env(CORNER)

# Report the worst paths at the slow corner
report_checks -corner $corner -path_delay max -group_path_count 10 -fields {slew cap fanout} -digits 1 > $report
report_checks -corner $corner -path_delay min -group_path_count 5 -digits 1 >> $report
report_tns -digits 1 >> $report
report_checks -corner $corner -path_delay max -group_path_count 2000 -format end -digits 1 \
  > $::env(REPORTS_DIR)/synth_endpoints.rpt
report_design_area >> $report

# Print one summary line for the results table
set cells [llength [get_cells -hierarchical *]]
set area [sta::format_area [rsz::design_area] 1]
set ends [find_timing_paths -corner $corner -path_delay max -group_path_count 1 -sort_by_slack]
if { [llength $ends] == 0 } {
  puts "summary: $::env(DESIGN_NAME) cells $cells area $area wns none (no constrained path)"
} else {
  set path [lindex $ends 0]
  set slack [format %.1f [get_property $path slack]]
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]
  puts "summary: $::env(DESIGN_NAME) cells $cells area $area wns $slack from $start to $end"
}
