dv/common/sdw_tb_pkg.sv
rtl/common/sdw_pkg.sv
rtl/common/sdw_skid.sv
rtl/units/sdw_ingest.sv
rtl/check/sdw_stream_chk.sv
rtl/check/sdw_ready_reset_chk.sv
rtl/check/sdw_skid_chk.sv
rtl/check/sdw_ingest_chk.sv
dv/unit/ingest/tb_ingest.sv
