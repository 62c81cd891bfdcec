`verilator_config

// The shared package holds the widths of every unit, so each unit alone leaves most of them unused
lint_off -rule UNUSEDPARAM -file "*rtl/common/sdw_pkg.sv"

// The last synchronizer flop drives the asynchronous resets of every unit, which is the purpose of the synchronizer
lint_off -rule SYNCASYNCNET -file "*rtl/common/sdw_rst_sync.sv"
