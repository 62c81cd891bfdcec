`verilator_config

// The shared package holds the widths of every unit, so each unit alone leaves most of them unused
lint_off -rule UNUSEDPARAM -file "*rtl/common/sdw_pkg.sv"

// The scale-sum lane result is never negative, so its sign bit stays unread
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/sdw_ctx_merge.sv" -match "*zlane_result*"

// Only the matrix lanes feed the largest-diagonal search, so the scale-sum lane's unnormalized sum stays unread
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/sdw_ctx_merge.sv" -match "*zlane_sum*"

// The beat number and last flag of the input are checked by the bound checker, not used by the logic
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/sdw_ctx.sv" -match "*rvt_ctx_beat*"

// Ctx reads only the address, timestamp, epoch, bank, channel and its parameters from the descriptor
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/sdw_ctx.sv" -match "*front_desc*"

// The full-set flag of a lookup is read only by the bound checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/sdw_ctx_lookup.sv" -match "*set_full*"

// The bound checker samples rst_n at the clock to check that no input is accepted in reset
lint_off -rule SYNCASYNCNET -file "*rtl/units/sdw_ctx.sv" -match "*rst_n*"
