`verilator_config

// The elevation lookup is built without its cosine half, so its cosine output is a constant zero and is not read
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/sdw_steer.sv" -match "*cos_el*"
