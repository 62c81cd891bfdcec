rtl/check/sdw_stream_chk.sv
rtl/check/sdw_ready_reset_chk.sv
rtl/check/sdw_fifo_chk.sv
rtl/check/sdw_skid_chk.sv
rtl/check/sdw_cfg_chk.sv
rtl/check/sdw_cov_chk.sv
rtl/check/sdw_ctx_chk.sv
rtl/check/sdw_drift_chk.sv
rtl/check/sdw_ingest_chk.sv
rtl/check/sdw_jac_chk.sv
rtl/check/sdw_order_chk.sv
rtl/check/sdw_rvt_chk.sv
rtl/check/sdw_sched_chk.sv
rtl/check/sdw_search_chk.sv
rtl/check/sdw_search_zoom_chk.sv
rtl/check/sdw_wr_chk.sv
rtl/check/sdw_steer_chk.sv
rtl/check/sdw_track_chk.sv
rtl/check/sdw_top_cover.sv
rtl/check/sdw_ctx_cover.sv
rtl/check/sdw_search_cover.sv
rtl/check/sdw_wr_cover.sv
rtl/check/sdw_order_cover.sv
rtl/check/sdw_track_cover.sv
