dv/common/sdw_tb_pkg.sv
rtl/common/sdw_pkg.sv
rtl/common/sdw_ram_sp.sv
rtl/units/sdw_track_atan.sv
rtl/units/sdw_track_cordic.sv
rtl/units/sdw_track_recip.sv
rtl/units/sdw_track_mul.sv
rtl/units/sdw_track_filter.sv
rtl/units/sdw_track_store.sv
rtl/units/sdw_track.sv
dv/unit/track/tb_track.sv
