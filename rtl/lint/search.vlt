`verilator_config

// Only the suppression reads the pair bit of a cost
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/sdw_search.sv" -match "*cost_info*"

// Reflection and wrapping bring zoom points into 0 to 900 and 0 to 3599, so the top bits of the signed angles are always zero
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/sdw_search_zoom.sv" -match "*norm_el*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/sdw_search_zoom.sv" -match "*norm_az*"

// The re-centring count and the zoom stage leave the zoom block for the bound checker only
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/sdw_search.sv" -match "*walk_count*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/sdw_search.sv" -match "*zoom_second*"

// The separation test reads the angles of a peak and not its cost
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/sdw_search_pick.sv" -match "*first*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/sdw_search_pick.sv" -match "*second*"

// The bound checker samples rst_n in its disable condition, which makes the reset look synchronous as well
lint_off -rule SYNCASYNCNET -file "*rtl/units/sdw_search.sv" -match "*rst_n*"

// The checker compares the echoed point and the smoothing lanes only
lint_off -rule UNUSEDSIGNAL -file "*rtl/check/sdw_search_chk.sv" -match "*steer_search_vec*"
