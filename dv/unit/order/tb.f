dv/common/sdw_tb_pkg.sv
rtl/common/sdw_pkg.sv
rtl/common/sdw_fifo.sv
rtl/units/sdw_order_log2.sv
rtl/units/sdw_order_count.sv
rtl/units/sdw_order.sv
rtl/check/sdw_order_chk.sv
rtl/check/sdw_order_cover.sv
dv/unit/order/tb_order.sv
