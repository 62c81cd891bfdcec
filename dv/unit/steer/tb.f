dv/common/sdw_tb_pkg.sv
rtl/common/sdw_pkg.sv
rtl/units/sdw_sine_rom.sv
rtl/units/sdw_steer_sine.sv
rtl/units/sdw_steer.sv
rtl/check/sdw_steer_chk.sv
dv/unit/steer/tb_steer.sv
