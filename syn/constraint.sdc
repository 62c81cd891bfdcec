# Timing constraints, ASAP7 (times in ps)

set clk_period 2500
set setup_uncertainty 50
set hold_uncertainty 20
set input_max 500
set input_min 50
set output_max 500
set output_min 50

# Clock insertion delay budgeted for a block. The ports are timed against a
# virtual clock with this latency, because the flops on the far side of every
# port sit at the same depth of the top-level clock tree as the block's own.
# A block whose own tree is longer gets its figure from config.mk, so hold
# repair after clock tree synthesis meets the output hold it will really see.
set tree_latency 150
if { [info exists ::env(SDW_TREE_LATENCY)] && $::env(SDW_TREE_LATENCY) ne "" } {
  set tree_latency $::env(SDW_TREE_LATENCY)
}

# Clocks
create_clock -name core_clock -period $clk_period [get_ports clk]
create_clock -name io_clock -period $clk_period

# Give io_clock its latency as source latency, because the flow marks every
# clock propagated after clock tree synthesis and a propagated virtual clock
# drops its network latency. The network latency of core_clock stands in for
# its tree until then.
set_clock_latency -source $tree_latency [get_clocks io_clock]
set_clock_latency $tree_latency [get_clocks core_clock]
set_clock_uncertainty -setup $setup_uncertainty [all_clocks]
set_clock_uncertainty -hold $hold_uncertainty [all_clocks]

# Ports
set reset_port [get_ports -quiet rst_n]
set data_inputs [delete_from_list [all_inputs] [get_ports -quiet {clk rst_n}]]
set_input_delay -max $input_max -clock io_clock $data_inputs
set_output_delay -max $output_max -clock io_clock [all_outputs]

# Time the hold side of the ports against the clock pin of one of the block's
# own flops when config.mk asks for it. Its arrival follows the block's tree at
# each corner, where io_clock keeps the slow-corner figure at the fast corner
# too. cfg needs this, because at its tree latency each of its 3,600 output
# bits would need well over 100 ps of hold buffers at the fast corner.
if { [info exists ::env(SDW_HOLD_REFERENCE)] && $::env(SDW_HOLD_REFERENCE) eq "1" } {
  set clock_pins {}
  foreach pin [all_registers -edge_triggered -clock_pins] {
    lappend clock_pins [get_full_name $pin]
  }
  set hold_reference [get_pins [lindex [lsort $clock_pins] 0]]
  set_input_delay -min $input_min -add_delay -clock core_clock -reference_pin $hold_reference $data_inputs
  set_output_delay -min $output_min -add_delay -clock core_clock -reference_pin $hold_reference [all_outputs]
} else {
  set_input_delay -min $input_min -clock io_clock $data_inputs
  set_output_delay -min $output_min -clock io_clock [all_outputs]
}

# Time rst_n as the synchronous input it is in every block but sdw_top, so
# the release into the clears of its flops is held by recovery and removal
# checks. Only the path into the two flops of sdw_rst_sync is left untimed,
# because rst_n asserts asynchronously there and the synchronizer releases it.
# The datapath submodules laid out alone have no reset port.
if { [llength $reset_port] > 0 } {
  set_input_delay -max $input_max -clock io_clock $reset_port
  set_input_delay -min $input_min -clock io_clock $reset_port
  set reset_sync [get_cells -quiet {u_rst_sync/* u_rst_sync.*}]
  if { [llength $reset_sync] > 0 } {
    set_false_path -from $reset_port -to $reset_sync
  }
}
