`verilator_config

// The shared package holds the widths of every unit, so each unit alone leaves most of them unused
lint_off -rule UNUSEDPARAM -file "*rtl/common/sdw_pkg.sv"
