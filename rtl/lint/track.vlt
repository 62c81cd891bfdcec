`verilator_config

// The shared package holds the widths of every unit, so each unit alone leaves most of them unused
lint_off -rule UNUSEDPARAM -file "*rtl/common/sdw_pkg.sv"

// Track reads only the address, timestamp and epoch from the descriptor
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/sdw_track.sv" -match "*in_desc*"

// The enable bit of the job parameters has chosen the update path before the filter starts
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/sdw_track_filter.sv" -match "*job_param*"

// The track word fills only the low bits of the macro word
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/sdw_track_store.sv" -match "*ram_rdata*"

// The bound checker samples rst_n at the clock to check that no input is accepted in reset
lint_off -rule SYNCASYNCNET -file "*rtl/units/sdw_track.sv" -match "*rst_n*"
