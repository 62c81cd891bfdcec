# Timing constraints, ASAP7 (times in ps)

set clk_period 2500
set input_max 500
set input_min 50
set output_max 500
set output_min 50

create_clock -name core_clock -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks core_clock]

set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -max $input_max -clock core_clock $data_inputs
set_input_delay -min $input_min -clock core_clock $data_inputs
set_output_delay -max $output_max -clock core_clock [all_outputs]
set_output_delay -min $output_min -clock core_clock [all_outputs]

# The reset input asserts asynchronously and is released through sdw_rst_sync,
# so only its path into the synchronizer is left untimed.
set_input_delay -max $input_max -clock core_clock [get_ports rst_n]
set_input_delay -min $input_min -clock core_clock [get_ports rst_n]
set_false_path -from [get_ports rst_n]
