// Top-level cover points

module sdw_top_cover
  import sdw_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             sched_all_abort,
    input sdw_ctrl_t                        cfg_sched_ctrl,
    input logic          [N_BANKS-1:0][2:0] bank_state_q,
    input logic                             commit_pending_q,
    input logic                             commit_bank_q,
    input logic                             sched_ingest_alloc_gnt,
    input logic          [  JOB_W-1:0]      sched_ingest_alloc_slot,
    input logic                             ingest_drift_valid,
    input logic                             drift_ingest_ready,
    input sdw_ing_smp_t                     ingest_drift_smp,
    input logic                             drift_cov_valid,
    input logic                             cov_drift_ready,
    input sdw_cal_smp_t                     drift_cov_smp,
    input logic                             cov_rvt_valid,
    input logic                             rvt_cov_ready,
    input sdw_cov_beat_t                    cov_rvt_beat,
    input logic                             rvt_ctx_valid,
    input logic                             ctx_rvt_ready,
    input sdw_mat_beat_t                    rvt_ctx_beat,
    input logic          [        2:0]      front_state_q,
    input logic          [        2:0]      merge_state_q,
    input logic                             ctx_jac_valid,
    input logic                             jac_ctx_ready,
    input sdw_jac_in_t                      ctx_jac_beat,
    input logic                             jac_order_valid,
    input logic                             order_jac_ready,
    input sdw_eig_beat_t                    jac_order_beat,
    input logic                             order_search_valid,
    input logic                             search_order_ready,
    input sdw_subspace_t                    order_search_sub,
    input logic                             search_track_valid,
    input logic                             track_search_ready,
    input sdw_result_t                      search_track_result,
    input logic                             m_axi_awvalid,
    input logic                             m_axi_awready,
    input logic                             m_axi_bvalid,
    input logic                             m_axi_bready
);

  localparam logic [2:0] BANK_STATE_LOADING = 3'd1;
  localparam logic [2:0] FRONT_START = 3'd1;
  localparam logic [2:0] FRONT_LOOKUP = 3'd2;
  localparam logic [2:0] MERGE_IDLE = 3'd0;
  localparam logic [2:0] MERGE_WRITE = 3'd6;

  // Beats and packets are not tracked for this many cycles after an abort, while the units flush
  localparam int unsigned ABORT_QUIET = 64;

  typedef enum int unsigned {
    STAGE_INGEST,
    STAGE_DRIFT,
    STAGE_COV,
    STAGE_RVT,
    STAGE_JAC,
    STAGE_ORDER,
    STAGE_SEARCH,
    STAGE_EVD_DONE,
    STAGES
  } stage_e;

  logic                                         abort_q;
  logic                                         abort_edge;
  logic [$clog2(ABORT_QUIET+1)-1:0]             quiet_q;
  logic [              EPOCH_W-1:0]             epoch_q;
  logic                                         flip;
  logic                                         pending_on_load_q;
  logic                                         burst_q;

  logic [               STAGES-1:0]             enter;
  logic [               STAGES-1:0][ JOB_W-1:0] enter_slot;
  logic [               STAGES-1:0]             leave;
  logic [               STAGES-1:0][ JOB_W-1:0] leave_slot;
  logic [               STAGES-1:0][N_JOBS-1:0] held_q;
  logic [               STAGES-1:0]             busy;

  logic                                         ctx_lookup;
  logic                                         ctx_merge;
  logic                                         ctx_write_back;

  // Jobs granted on a dual bank, by slot
  logic [               N_JOBS-1:0]             dual_q;

  // Events of the control plane
  assign abort_edge = sched_all_abort && !abort_q;
  assign flip = cfg_sched_ctrl.epoch != epoch_q;

  // Entry and exit of a job at every stage
  always_comb begin
    enter = '0;
    enter_slot = '0;
    leave = '0;
    leave_slot = '0;

    enter[STAGE_INGEST] = sched_ingest_alloc_gnt;
    enter_slot[STAGE_INGEST] = sched_ingest_alloc_slot;
    leave[STAGE_INGEST] = ingest_drift_valid && drift_ingest_ready && ingest_drift_smp.eop;
    leave_slot[STAGE_INGEST] = ingest_drift_smp.tag.slot;

    enter[STAGE_DRIFT] = ingest_drift_valid && drift_ingest_ready;
    enter_slot[STAGE_DRIFT] = ingest_drift_smp.tag.slot;
    leave[STAGE_DRIFT] = drift_cov_valid && cov_drift_ready && drift_cov_smp.eop;
    leave_slot[STAGE_DRIFT] = drift_cov_smp.tag.slot;

    enter[STAGE_COV] = drift_cov_valid && cov_drift_ready;
    enter_slot[STAGE_COV] = drift_cov_smp.tag.slot;
    leave[STAGE_COV] = cov_rvt_valid && rvt_cov_ready && cov_rvt_beat.last;
    leave_slot[STAGE_COV] = cov_rvt_beat.tag.slot;

    enter[STAGE_RVT] = cov_rvt_valid && rvt_cov_ready;
    enter_slot[STAGE_RVT] = cov_rvt_beat.tag.slot;
    leave[STAGE_RVT] = rvt_ctx_valid && ctx_rvt_ready && rvt_ctx_beat.last;
    leave_slot[STAGE_RVT] = rvt_ctx_beat.tag.slot;

    enter[STAGE_JAC] = ctx_jac_valid && jac_ctx_ready;
    enter_slot[STAGE_JAC] = ctx_jac_beat.tag.slot;
    leave[STAGE_JAC] = jac_order_valid && order_jac_ready && jac_order_beat.last;
    leave_slot[STAGE_JAC] = jac_order_beat.tag.slot;

    enter[STAGE_ORDER] = jac_order_valid && order_jac_ready;
    enter_slot[STAGE_ORDER] = jac_order_beat.tag.slot;
    leave[STAGE_ORDER] = order_search_valid && search_order_ready;
    leave_slot[STAGE_ORDER] = order_search_sub.tag.slot;

    enter[STAGE_SEARCH] = order_search_valid && search_order_ready;
    enter_slot[STAGE_SEARCH] = order_search_sub.tag.slot;
    leave[STAGE_SEARCH] = search_track_valid && track_search_ready;
    leave_slot[STAGE_SEARCH] = search_track_result.tag.slot;

    enter[STAGE_EVD_DONE] = jac_order_valid && order_jac_ready && jac_order_beat.last;
    enter_slot[STAGE_EVD_DONE] = jac_order_beat.tag.slot;
    leave[STAGE_EVD_DONE] = order_search_valid && search_order_ready;
    leave_slot[STAGE_EVD_DONE] = order_search_sub.tag.slot;
  end

  always_comb begin
    for (int stage = 0; stage < STAGES; stage++) busy[stage] = |held_q[stage];
  end

  assign ctx_lookup = (front_state_q == FRONT_START) || (front_state_q == FRONT_LOOKUP);
  assign ctx_merge = (merge_state_q != MERGE_IDLE) && (merge_state_q != MERGE_WRITE);
  assign ctx_write_back = merge_state_q == MERGE_WRITE;

  // Track jobs held by each stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q <= 1'b0;
      quiet_q <= '0;
      epoch_q <= '0;
      pending_on_load_q <= 1'b0;
      burst_q <= 1'b0;
      held_q <= '0;
      dual_q <= '0;
    end else begin
      abort_q <= sched_all_abort;
      if (sched_ingest_alloc_gnt) dual_q[sched_ingest_alloc_slot] <= cfg_sched_ctrl.dual;
      epoch_q <= cfg_sched_ctrl.epoch;

      if (flip || !commit_pending_q) begin
        pending_on_load_q <= 1'b0;
      end else if (bank_state_q[commit_bank_q] == BANK_STATE_LOADING) begin
        pending_on_load_q <= 1'b1;
      end

      if (m_axi_awvalid && m_axi_awready) begin
        burst_q <= 1'b1;
      end else if (m_axi_bvalid && m_axi_bready) begin
        burst_q <= 1'b0;
      end

      if (sched_all_abort) begin
        quiet_q <= ($bits(quiet_q))'(ABORT_QUIET);
        held_q  <= '0;
      end else begin
        if (quiet_q != '0) quiet_q <= quiet_q - 1'b1;
        for (int stage = 0; stage < STAGES; stage++) begin
          if (leave[stage]) held_q[stage][leave_slot[stage]] <= 1'b0;
          if (enter[stage] && quiet_q == '0 &&
              !(leave[stage] && leave_slot[stage] == enter_slot[stage])) begin
            held_q[stage][enter_slot[stage]] <= 1'b1;
          end
        end
      end
    end
  end

  // Epoch commits
  c_commit_during_load :
  cover property (@(posedge clk) disable iff (!rst_n) flip && pending_on_load_q);

  c_commit_jac_busy :
  cover property (@(posedge clk) disable iff (!rst_n) flip && busy[STAGE_JAC]);

  c_commit_before_search :
  cover property (@(posedge clk) disable iff (!rst_n) flip && busy[STAGE_EVD_DONE]);

  c_commit_record_burst :
  cover property (@(posedge clk) disable iff (!rst_n) flip && burst_q);

  // Abort stages
  c_abort_ingest :
  cover property (@(posedge clk) disable iff (!rst_n) abort_edge && busy[STAGE_INGEST]);

  c_abort_drift :
  cover property (@(posedge clk) disable iff (!rst_n) abort_edge && busy[STAGE_DRIFT]);

  c_abort_cov :
  cover property (@(posedge clk) disable iff (!rst_n) abort_edge && busy[STAGE_COV]);

  c_abort_rvt :
  cover property (@(posedge clk) disable iff (!rst_n) abort_edge && busy[STAGE_RVT]);

  c_abort_ctx_lookup :
  cover property (@(posedge clk) disable iff (!rst_n) abort_edge && ctx_lookup);

  c_abort_ctx_merge :
  cover property (@(posedge clk) disable iff (!rst_n) abort_edge && ctx_merge);

  c_abort_ctx_write_back :
  cover property (@(posedge clk) disable iff (!rst_n) abort_edge && ctx_write_back);

  c_abort_jac :
  cover property (@(posedge clk) disable iff (!rst_n) abort_edge && busy[STAGE_JAC]);

  c_abort_order :
  cover property (@(posedge clk) disable iff (!rst_n) abort_edge && busy[STAGE_ORDER]);

  c_abort_search :
  cover property (@(posedge clk) disable iff (!rst_n) abort_edge && busy[STAGE_SEARCH]);

  c_abort_record_burst :
  cover property (@(posedge clk) disable iff (!rst_n) abort_edge && burst_q);

  c_abort_dual_drift_cov :
  cover property (@(posedge clk) disable iff (!rst_n)
      abort_edge && ((held_q[STAGE_DRIFT] | held_q[STAGE_COV]) & dual_q) != '0);

endmodule

bind sdw_top sdw_top_cover u_sdw_top_cover (
    .clk                    (clk),
    .rst_n                  (rst_sync_n),
    .sched_all_abort        (sched_all_abort),
    .cfg_sched_ctrl         (cfg_sched_ctrl),
    .bank_state_q           (u_cfg.bank_state_q),
    .commit_pending_q       (u_cfg.commit_pending_q),
    .commit_bank_q          (u_cfg.commit_bank_q),
    .sched_ingest_alloc_gnt (sched_ingest_alloc_gnt),
    .sched_ingest_alloc_slot(sched_ingest_alloc_slot),
    .ingest_drift_valid     (ingest_drift_valid),
    .drift_ingest_ready     (drift_ingest_ready),
    .ingest_drift_smp       (ingest_drift_smp),
    .drift_cov_valid        (drift_cov_valid),
    .cov_drift_ready        (cov_drift_ready),
    .drift_cov_smp          (drift_cov_smp),
    .cov_rvt_valid          (cov_rvt_valid),
    .rvt_cov_ready          (rvt_cov_ready),
    .cov_rvt_beat           (cov_rvt_beat),
    .rvt_ctx_valid          (rvt_ctx_valid),
    .ctx_rvt_ready          (ctx_rvt_ready),
    .rvt_ctx_beat           (rvt_ctx_beat),
    .front_state_q          (u_ctx.front_state_q),
    .merge_state_q          (u_ctx.u_merge.state_q),
    .ctx_jac_valid          (ctx_jac_valid),
    .jac_ctx_ready          (jac_ctx_ready),
    .ctx_jac_beat           (ctx_jac_beat),
    .jac_order_valid        (jac_order_valid),
    .order_jac_ready        (order_jac_ready),
    .jac_order_beat         (jac_order_beat),
    .order_search_valid     (order_search_valid),
    .search_order_ready     (search_order_ready),
    .order_search_sub       (order_search_sub),
    .search_track_valid     (search_track_valid),
    .track_search_ready     (track_search_ready),
    .search_track_result    (search_track_result),
    .m_axi_awvalid          (m_axi_awvalid),
    .m_axi_awready          (m_axi_awready),
    .m_axi_bvalid           (m_axi_bvalid),
    .m_axi_bready           (m_axi_bready)
);
