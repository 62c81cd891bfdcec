dv/common/sdw_tb_pkg.sv
rtl/common/sdw_pkg.sv
rtl/common/sdw_cordic_pkg.sv
rtl/common/sdw_fifo.sv
rtl/common/sdw_cordic_stage.sv
rtl/common/sdw_cordic_rot.sv
rtl/units/sdw_drift_rx.sv
rtl/units/sdw_drift_vec.sv
rtl/units/sdw_drift_pick.sv
rtl/units/sdw_drift_cal.sv
rtl/units/sdw_drift.sv
rtl/check/sdw_stream_chk.sv
rtl/check/sdw_ready_reset_chk.sv
rtl/check/sdw_fifo_chk.sv
rtl/check/sdw_drift_chk.sv
dv/unit/drift/tb_drift.sv
