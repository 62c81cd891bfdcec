`verilator_config

// The elevation lookup shares the sine and cosine module, and only its sine is needed; synthesis removes the cosine half
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/sdw_steer.sv" -match "*cos_el*"
