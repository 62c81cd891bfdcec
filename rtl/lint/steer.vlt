`verilator_config

// The elevation lookup uses the sine and cosine module, and only its sine is needed
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/sdw_steer.sv" -match "*cos_el*"
