`verilator_config

// The shared package holds the widths of every unit, so each unit alone leaves most of them unused
lint_off -rule UNUSEDPARAM -file "*rtl/common/sdw_pkg.sv"

// Only the tag bits of the sequence number travel with the job, and the job table keeps the whole number
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/sdw_ingest.sv" -match "*sched_ingest_alloc_seq*"
