`verilator_config

// The beat number and last flag of the input are implied by the unit's own count and are checked by assertion only
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/sdw_rvt.sv" -match "*cov_rvt_beat*"

// The checker's assertions take the asynchronous reset as their disable condition
lint_off -rule SYNCASYNCNET -file "*rtl/check/sdw_rvt_chk.sv" -match "*rst_n*"

// With the checker bound, the unit's reset net also feeds that disable condition
lint_off -rule SYNCASYNCNET -file "*rtl/units/sdw_rvt.sv" -match "*rst_n*"
