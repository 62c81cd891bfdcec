[tasks]
bmc
prove
cover

[options]
bmc: mode bmc
bmc: depth 40
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 60

[engines]
bmc: abc bmc3
prove: smtbmc yices
cover: smtbmc yices

[script]
# bmc and cover shorten the bank image to two beats, four for a dual image, so that loads and
# commits fit their depth
prove: read_slang -D FORMAL sdw_pkg.sv sdw_fifo.sv sdw_sched.sv sdw_cfg_load.sv sdw_cfg_tab_stub.sv sdw_cfg.sv sdw_wr.sv sdw_sched_chk.sv sdw_cfg_chk.sv sdw_wr_chk.sv sdw_ctrl_prop.sv sdw_ctrl_formal.sv --top sdw_ctrl_formal
~prove: read_slang -D FORMAL sdw_pkg.sv sdw_fifo.sv sdw_sched.sv sdw_cfg_load.sv sdw_cfg_tab_stub.sv sdw_cfg.sv sdw_wr.sv sdw_sched_chk.sv sdw_cfg_chk.sv sdw_wr_chk.sv sdw_ctrl_prop.sv sdw_ctrl_formal.sv --top sdw_ctrl_formal -G IMAGE_BEATS=2 -G IMAGE_DUAL_BEATS=4
prep -top sdw_ctrl_formal
async2sync

[files]
../../rtl/common/sdw_pkg.sv
../../rtl/common/sdw_fifo.sv
../../rtl/units/sdw_sched.sv
../../rtl/units/sdw_cfg_load.sv
sdw_cfg_tab_stub.sv
../../rtl/units/sdw_cfg.sv
../../rtl/units/sdw_wr.sv
../../rtl/check/sdw_sched_chk.sv
../../rtl/check/sdw_cfg_chk.sv
../../rtl/check/sdw_wr_chk.sv
sdw_ctrl_prop.sv
sdw_ctrl_formal.sv
