`verilator_config

// Order sorts by value and takes the job fields from the first beat, so col and last of a beat are read only by the bound checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/sdw_order.sv" -match "*jac_order_beat*"

// The occupancy of the output buffer is read only by the bound checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/sdw_order.sv" -match "*out_count*"

// The bound checker samples rst_n in its disable condition, which makes the reset look synchronous as well
lint_off -rule SYNCASYNCNET -file "*rtl/units/sdw_order.sv" -match "*rst_n*"
