# Static timing of the routed block at both corners

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

set report $::env(REPORTS_DIR)/route_timing.rpt
set summary_file $::env(REPORTS_DIR)/route_summary.rpt
file delete $report $summary_file
set summary [open $summary_file w]

proc summary_line { channel text } {
  puts "summary: $::env(DESIGN_NAME) $text"
  puts $channel $text
}

# Return the worst slack of the path groups at one corner, or none
proc worst_slack_of { corner delay groups } {
  set paths [find_timing_paths -corner $corner -path_delay $delay -path_group $groups \
    -group_path_count 1 -sort_by_slack]
  if { [llength $paths] == 0 } {
    return none
  }
  return [format %.1f [get_property [lindex $paths 0] slack]]
}

# Name the reset port, or none for a datapath submodule
set reset_port [get_ports -quiet rst_n]
if { [llength $reset_port] > 0 } {
  summary_line $summary "reset port rst_n"
} else {
  summary_line $summary "reset port none"
}

# Report setup, hold, recovery and removal at every corner
set clock_groups {}
foreach clock [all_clocks] {
  lappend clock_groups [get_name $clock]
}
foreach corner $::env(CORNERS) {
  report_checks -corner $corner -path_delay max -group_path_count 5 -digits 1 >> $report
  report_checks -corner $corner -path_delay min -group_path_count 5 -digits 1 >> $report
  set setup [worst_slack_of $corner max $clock_groups]
  set hold [worst_slack_of $corner min $clock_groups]
  set recovery [worst_slack_of $corner max asynchronous]
  set removal [worst_slack_of $corner min asynchronous]
  summary_line $summary "corner $corner setup $setup hold $hold recovery $recovery removal $removal"
}

# Report the insertion delay from the clock port to the flops
set latency_file $::env(REPORTS_DIR)/route_latency.rpt
file delete $latency_file
foreach corner $::env(CORNERS) {
  set channel [open $latency_file a]
  puts $channel "corner $corner"
  close $channel
  report_clock_latency -clocks core_clock -scenes $corner -digits 1 >> $latency_file
}

# Count the signal nets with and without wires
set routed 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] ne "SIGNAL" && [$net getSigType] ne "CLOCK" } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  } else {
    incr routed
  }
}
# Count the cells without the fillers and well taps
set instances 0
set cells 0
foreach inst [[ord::get_db_block] getInsts] {
  incr instances
  if { [lsearch -exact {CORE_SPACER CORE_WELLTAP} [[$inst getMaster] getType]] < 0 } {
    incr cells
  }
}
summary_line $summary "nets routed $routed unrouted $unrouted"
summary_line $summary "instances $instances cells $cells"
close $summary
report_design_area
