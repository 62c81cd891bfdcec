-f rtl/sdw.f
-f rtl/sdw_check.f
dv/tb/sdw_tb_axi_mem.sv
dv/tb/sdw_tb_ctx_monitor.sv
dv/tb/sdw_tb_chain_probe.sv
dv/tb/tb_top.sv
