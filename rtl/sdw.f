rtl/common/sdw_pkg.sv
rtl/common/sdw_cordic_pkg.sv
rtl/common/sdw_fifo.sv
rtl/common/sdw_skid.sv
rtl/common/sdw_ram_sp.sv
rtl/common/sdw_rst_sync.sv
rtl/common/sdw_cordic_stage.sv
rtl/common/sdw_cordic_rot.sv
rtl/units/sdw_ingest.sv
rtl/units/sdw_drift_rx.sv
rtl/units/sdw_drift_pick.sv
rtl/units/sdw_drift_vec.sv
rtl/units/sdw_drift_cal.sv
rtl/units/sdw_drift.sv
rtl/units/sdw_cov_array.sv
rtl/units/sdw_cov.sv
rtl/units/sdw_rvt_root2.sv
rtl/units/sdw_rvt.sv
rtl/units/sdw_ctx_lookup.sv
rtl/units/sdw_ctx_lane.sv
rtl/units/sdw_ctx_merge.sv
rtl/units/sdw_ctx.sv
rtl/units/sdw_jac_dpe.sv
rtl/units/sdw_jac_ope.sv
rtl/units/sdw_jac_vpe.sv
rtl/units/sdw_jac_array.sv
rtl/units/sdw_jac_ctrl.sv
rtl/units/sdw_jac.sv
rtl/units/sdw_order_log2.sv
rtl/units/sdw_order_count.sv
rtl/units/sdw_order.sv
rtl/units/sdw_sine_rom.sv
rtl/units/sdw_steer_sine.sv
rtl/units/sdw_steer.sv
rtl/units/sdw_search_mul.sv
rtl/units/sdw_search_fold.sv
rtl/units/sdw_search_dot.sv
rtl/units/sdw_search_norm.sv
rtl/units/sdw_search_square.sv
rtl/units/sdw_search_cost.sv
rtl/units/sdw_search_nms.sv
rtl/units/sdw_search_rank.sv
rtl/units/sdw_search_zoom.sv
rtl/units/sdw_search_pick.sv
rtl/units/sdw_search.sv
rtl/units/sdw_sched.sv
rtl/units/sdw_cfg_load.sv
rtl/units/sdw_cfg_tab.sv
rtl/units/sdw_cfg.sv
rtl/units/sdw_wr.sv
rtl/units/sdw_track_atan.sv
rtl/units/sdw_track_recip.sv
rtl/units/sdw_track_cordic.sv
rtl/units/sdw_track_mul.sv
rtl/units/sdw_track_filter.sv
rtl/units/sdw_track_store.sv
rtl/units/sdw_track.sv
rtl/sdw_top.sv
