dv/common/sdw_tb_pkg.sv
rtl/common/sdw_pkg.sv
rtl/common/sdw_fifo.sv
rtl/units/sdw_cov_array.sv
rtl/units/sdw_cov.sv
rtl/check/sdw_stream_chk.sv
rtl/check/sdw_ready_reset_chk.sv
rtl/check/sdw_fifo_chk.sv
rtl/check/sdw_cov_chk.sv
dv/unit/cov/tb_cov.sv
