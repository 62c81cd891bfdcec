`verilator_config

// Row costs arrive on both lanes together, so lane 0 alone marks a group and lane 1 valid is read only by the bound checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/sdw_search.sv" -match "*cost_valid*"

// The spare bits of the steer info field are written as zero and never read
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/sdw_search.sv" -match "*cost_info*"

// Reflection and wrapping bring zoom points into 0 to 900 and 0 to 3599, so the top bits of the signed angles are always zero
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/sdw_search.sv" -match "*norm_el*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/sdw_search.sv" -match "*norm_az*"

// The bound checker samples rst_n in its disable condition, which makes the reset look synchronous as well
lint_off -rule SYNCASYNCNET -file "*rtl/units/sdw_search.sv" -match "*rst_n*"

// The checker compares the echoed point of lane 0 only, because both lanes share one pipeline
lint_off -rule UNUSEDSIGNAL -file "*rtl/check/sdw_search_chk.sv" -match "*steer_search_vec*"
