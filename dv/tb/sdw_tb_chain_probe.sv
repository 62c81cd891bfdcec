// Job chain probe

module sdw_tb_chain_probe
  import sdw_pkg::*;
(
    input logic                          clk,
    input logic                          rst_sync_n,
    input logic                          s_axis_tvalid,
    input logic                          s_axis_tready,
    input logic                          s_axis_tlast,
    input logic                          ingest_sched_alloc_req,
    input logic                          sched_ingest_alloc_gnt,
    input logic              [JOB_W-1:0] sched_ingest_alloc_slot,
    input logic                          ingest_drift_valid,
    input logic                          drift_ingest_ready,
    input sdw_ing_smp_t                  ingest_drift_smp,
    input logic                          drift_sched_evt_valid,
    input sdw_drift_evt_t                drift_sched_evt,
    input logic                          drift_cov_valid,
    input logic                          cov_drift_ready,
    input sdw_cal_smp_t                  drift_cov_smp,
    input logic                          cov_rvt_valid,
    input logic                          rvt_cov_ready,
    input sdw_cov_beat_t                 cov_rvt_beat,
    input logic                          rvt_ctx_valid,
    input logic                          ctx_rvt_ready,
    input sdw_mat_beat_t                 rvt_ctx_beat,
    input logic                          ctx_jac_valid,
    input logic                          jac_ctx_ready,
    input sdw_jac_in_t                   ctx_jac_beat,
    input logic                          jac_order_valid,
    input logic                          order_jac_ready,
    input sdw_eig_beat_t                 jac_order_beat,
    input logic                          order_search_valid,
    input logic                          search_order_ready,
    input sdw_subspace_t                 order_search_sub,
    input logic                          search_track_valid,
    input logic                          track_search_ready,
    input sdw_result_t                   search_track_result,
    input logic                          track_wr_valid,
    input logic                          wr_track_ready,
    input sdw_track_result_t             track_wr_result,
    input logic                          wr_sched_issue,
    input logic                          wr_sched_retire,
    input logic              [JOB_W-1:0] sched_wr_head_slot
);

  bit              enable;
  longint unsigned cycle;

  initial enable = $test$plusargs("chain");

  // Count cycles as the testbench does
  always @(posedge clk) cycle <= cycle + 1;
  initial cycle = 0;

  // Print every handshake at a unit boundary of a job
  always @(posedge clk) begin
    if (enable && rst_sync_n) begin
      if (s_axis_tvalid && s_axis_tready && s_axis_tlast) $display("chain %0d tlast", cycle);
      if (ingest_sched_alloc_req && sched_ingest_alloc_gnt)
        $display("chain %0d grant slot %0d", cycle, sched_ingest_alloc_slot);
      if (ingest_drift_valid && drift_ingest_ready && ingest_drift_smp.eop)
        $display("chain %0d ingest_drift_eop slot %0d", cycle, ingest_drift_smp.tag.slot);
      if (drift_sched_evt_valid)
        $display("chain %0d drift_evt slot %0d", cycle, drift_sched_evt.slot);
      if (drift_cov_valid && cov_drift_ready && drift_cov_smp.eop)
        $display("chain %0d drift_cov_eop slot %0d", cycle, drift_cov_smp.tag.slot);
      if (cov_rvt_valid && rvt_cov_ready && cov_rvt_beat.beat == '0)
        $display("chain %0d cov_rvt_first slot %0d", cycle, cov_rvt_beat.tag.slot);
      if (cov_rvt_valid && rvt_cov_ready && cov_rvt_beat.last)
        $display("chain %0d cov_rvt_last slot %0d", cycle, cov_rvt_beat.tag.slot);
      if (rvt_ctx_valid && ctx_rvt_ready && rvt_ctx_beat.beat == '0)
        $display("chain %0d rvt_ctx_first slot %0d", cycle, rvt_ctx_beat.tag.slot);
      if (rvt_ctx_valid && ctx_rvt_ready && rvt_ctx_beat.last)
        $display("chain %0d rvt_ctx_last slot %0d", cycle, rvt_ctx_beat.tag.slot);
      if (ctx_jac_valid && jac_ctx_ready && ctx_jac_beat.beat == '0)
        $display("chain %0d ctx_jac_first slot %0d", cycle, ctx_jac_beat.tag.slot);
      if (ctx_jac_valid && jac_ctx_ready && ctx_jac_beat.last)
        $display("chain %0d ctx_jac_last slot %0d", cycle, ctx_jac_beat.tag.slot);
      if (jac_order_valid && order_jac_ready && jac_order_beat.col == '0)
        $display("chain %0d jac_order_first slot %0d", cycle, jac_order_beat.tag.slot);
      if (jac_order_valid && order_jac_ready && jac_order_beat.last)
        $display("chain %0d jac_order_last slot %0d", cycle, jac_order_beat.tag.slot);
      if (order_search_valid && search_order_ready)
        $display("chain %0d order_search slot %0d", cycle, order_search_sub.tag.slot);
      if (search_track_valid && track_search_ready)
        $display("chain %0d search_track slot %0d", cycle, search_track_result.tag.slot);
      if (track_wr_valid && wr_track_ready)
        $display("chain %0d track_wr slot %0d", cycle, track_wr_result.result.tag.slot);
      if (wr_sched_issue) $display("chain %0d wr_issue slot %0d", cycle, sched_wr_head_slot);
      if (wr_sched_retire) $display("chain %0d wr_retire slot %0d", cycle, sched_wr_head_slot);
    end
  end

endmodule

bind sdw_top sdw_tb_chain_probe u_chain_probe (.*);
