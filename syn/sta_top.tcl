# Static timing of the joined top

# Read the slow-corner libraries and the joined netlist
foreach lib $::env(SDW_LIBS) {
  read_liberty $lib
}
puts "sta_top: reading $::env(SDW_NETLIST)"
read_verilog $::env(SDW_NETLIST)
link_design sdw_top
read_sdc $::env(SDW_SDC)

# Leave recovery and removal untimed, because the synchronizer output drives
# the clears of every unit on one unbuffered net, and an inverter driving
# 5,680 clear pins takes about 13 ns in the slow-corner tables. Each unit
# times the release from its own rst_n port after routing, and the reset
# tree of sdw_top is built only by a layout of the top.
set sta_recovery_removal_checks_enabled 0

# Report the worst paths and every endpoint in order of slack
set report $::env(SDW_REPORTS)/synth_timing.rpt
puts "sta_top: timing, reports in $::env(SDW_REPORTS)"
report_checks -path_delay max -group_path_count 20 -fields {slew cap fanout} -digits 1 > $report
report_checks -path_delay min -group_path_count 5 -digits 1 >> $report
report_tns -digits 1 >> $report
report_checks -path_delay max -group_path_count 20000 -endpoint_path_count 1 -format end -digits 1 \
  > $::env(SDW_REPORTS)/synth_endpoints.rpt

# Report the worst path into each unit, which is where the paths between units end
foreach inst [get_cells u_*] {
  set name [get_full_name $inst]
  if { [string first "." $name] >= 0 } {
    continue
  }
  set pins [get_pins -of_objects $inst -filter "direction == input"]
  set paths [find_timing_paths -through $pins -path_delay max -group_path_count 1 -sort_by_slack]
  if { [llength $paths] == 0 } {
    puts "unit_input: $name none"
    continue
  }
  set path [lindex $paths 0]
  puts [format "unit_input: %s slack %.1f from %s to %s" $name [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
}

# Print one summary line
set ends [find_timing_paths -path_delay max -group_path_count 1 -sort_by_slack]
if { [llength $ends] == 0 } {
  puts "summary: sdw_top wns none (no constrained path)"
  exit 1
}
set path [lindex $ends 0]
set slack [format %.1f [get_property $path slack]]
set start [get_full_name [get_property $path startpoint]]
set end [get_full_name [get_property $path endpoint]]
puts "summary: sdw_top wns $slack from $start to $end"
