[tasks]
prove

[options]
prove: mode prove
prove: depth 8

[engines]
prove: smtbmc yices

[script]
read_slang sdw_pkg.sv sdw_jac_ctrl.sv sdw_jac_ctrl_prop.sv sdw_jac_ctrl_formal.sv --top sdw_jac_ctrl_formal
prep -top sdw_jac_ctrl_formal

[files]
../../rtl/common/sdw_pkg.sv
../../rtl/units/sdw_jac_ctrl.sv
sdw_jac_ctrl_prop.sv
sdw_jac_ctrl_formal.sv
