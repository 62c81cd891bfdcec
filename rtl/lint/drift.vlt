`verilator_config

// The shared package holds the widths of every unit, so each unit alone leaves most of them unused
lint_off -rule UNUSEDPARAM -file "*rtl/common/sdw_pkg.sv"

// Drift reads only the channel, slot flag, bank and its three limits from the job descriptor
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/sdw_drift.sv" -match "*desc*"

// The pair and bridge vectoring needs only the angle, not the magnitude or its shift
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/sdw_drift.sv" -match "*vec_b_mag*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/sdw_drift.sv" -match "*vec_b_shift*"

// The output FIFO cannot fill because issue is limited by credit, so its ready is read only by the bound checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/sdw_drift.sv" -match "*fifo_in_ready*"

// The buffers use their own counters, and the tag, status and index of the input are read by the top or the checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/sdw_drift_rx.sv" -match "*in_smp*"

// Only the 24 bits at the scale of the bridge ratio are needed, the phase wraps above them
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/sdw_drift_pick.sv" -match "*prod_s2*"

// The fraction bits below the rounding point are dropped
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/sdw_drift_cal.sv" -match "*re_s4*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/sdw_drift_cal.sv" -match "*im_s4*"
