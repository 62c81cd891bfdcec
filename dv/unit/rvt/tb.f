dv/common/sdw_tb_pkg.sv
rtl/common/sdw_pkg.sv
rtl/common/sdw_skid.sv
rtl/units/sdw_rvt_root2.sv
rtl/units/sdw_rvt.sv
rtl/check/sdw_stream_chk.sv
rtl/check/sdw_ready_reset_chk.sv
rtl/check/sdw_skid_chk.sv
rtl/check/sdw_rvt_chk.sv
dv/unit/rvt/tb_rvt.sv
