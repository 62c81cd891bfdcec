dv/common/sdw_tb_pkg.sv
rtl/common/sdw_pkg.sv
rtl/common/sdw_skid.sv
rtl/units/sdw_jac_dpe.sv
rtl/units/sdw_jac_ope.sv
rtl/units/sdw_jac_vpe.sv
rtl/units/sdw_jac_array.sv
rtl/units/sdw_jac_ctrl.sv
rtl/units/sdw_jac.sv
rtl/units/sdw_jac8_top.sv
rtl/check/sdw_stream_chk.sv
rtl/check/sdw_ready_reset_chk.sv
rtl/check/sdw_skid_chk.sv
rtl/check/sdw_jac_chk.sv
dv/unit/jac/tb_jac.sv
