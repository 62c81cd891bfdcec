rtl/common/sdw_pkg.sv
rtl/common/sdw_skid.sv
rtl/units/sdw_jac_dpe.sv
rtl/units/sdw_jac_ope.sv
rtl/units/sdw_jac_vpe.sv
rtl/units/sdw_jac_array.sv
rtl/units/sdw_jac_ctrl.sv
rtl/units/sdw_jac8_top.sv
dv/unit/jac8/tb_jac8.sv
