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
rtl/check/sdw_stream_chk.sv
rtl/check/sdw_track_chk.sv
rtl/check/sdw_track_cover.sv
dv/unit/track/tb_track.sv
