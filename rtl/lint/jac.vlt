`verilator_config

// The shared package holds the widths of every unit, so each unit alone leaves most of them unused
lint_off -rule UNUSEDPARAM -file "*rtl/common/sdw_pkg.sv"

// Beat index, last flag and exponent of the input are checked by the bound checker, and the exponent stays with the context
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/sdw_jac.sv" -match "*ctx_jac_beat*"

// The bound checker samples rst_n in disable iff, which Verilator counts as a synchronous use of the asynchronous reset
lint_off -rule SYNCASYNCNET -file "*rtl/units/sdw_jac.sv" -match "*rst_n*"
