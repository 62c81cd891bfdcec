rtl/common/sdw_pkg.sv
rtl/common/sdw_fifo.sv
rtl/common/sdw_ram_sp.sv
rtl/common/sdw_rst_sync.sv
rtl/units/sdw_sched.sv
rtl/units/sdw_cfg_load.sv
rtl/units/sdw_cfg_tab.sv
rtl/units/sdw_cfg.sv
rtl/units/sdw_wr.sv
rtl/check/sdw_ready_reset_chk.sv
rtl/check/sdw_fifo_chk.sv
rtl/check/sdw_sched_chk.sv
rtl/check/sdw_cfg_chk.sv
rtl/check/sdw_wr_chk.sv
rtl/check/sdw_wr_cover.sv
dv/tb/sdw_tb_axi_mem.sv
dv/unit/ctrl/tb_ctrl.sv
