`verilator_config

// The queue occupancy output of sdw_fifo is read only by the bound FIFO checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/sdw_cov.sv" -match "*queue_count*"

// The checker's assertions take the asynchronous reset as their disable condition
lint_off -rule SYNCASYNCNET -file "*rtl/check/sdw_cov_chk.sv" -match "*rst_n*"

// With the checker bound, the unit's reset net also feeds that disable condition
lint_off -rule SYNCASYNCNET -file "*rtl/units/sdw_cov.sv" -match "*rst_n*"

// The stream checker's abort input keeps the name of the abort pulse it is tied to
lint_off -rule SYMRSVDWORD -file "*rtl/check/sdw_stream_chk.sv" -match "*abort*"
