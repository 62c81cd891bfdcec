// Job table against its mutant copy

module sdw_sched_miter
  import sdw_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 ingest_sched_alloc_req,
    input logic                 ingest_sched_hdr_valid,
    input sdw_hdr_evt_t         ingest_sched_hdr,
    input logic                 ingest_sched_close_valid,
    input logic     [JOB_W-1:0] ingest_sched_close_slot,
    input logic                 drift_sched_evt_valid,
    input sdw_drift_evt_t       drift_sched_evt,
    input logic                 cov_sched_end_valid,
    input sdw_end_evt_t         cov_sched_end,
    input logic                 ctx_sched_evt_valid,
    input sdw_ctx_evt_t         ctx_sched_evt,
    input logic                 wr_sched_issue,
    input logic                 wr_sched_retire,
    input sdw_ctrl_t            cfg_sched_ctrl
);

  // Outputs of one job table
  typedef struct packed {
    logic                            sched_ingest_alloc_gnt;
    logic [JOB_W-1:0]                sched_ingest_alloc_slot;
    logic [SEQ_W-1:0]                sched_ingest_alloc_seq;
    logic                            sched_ingest_alloc_bank;
    sdw_job_desc_t [N_JOBS-1:0]      sched_all_desc;
    logic                            sched_wr_head_valid;
    logic [JOB_W-1:0]                sched_wr_head_slot;
    sdw_job_desc_t                   sched_wr_head_desc;
    sdw_job_stat_t                   sched_wr_head_stat;
    logic                            sched_all_abort;
    sdw_sched_stat_t                 sched_cfg_stat;
  } sched_out_t;

  sched_out_t design_out;
  sched_out_t mutant_out;
  sdw_track_job_t [N_JOBS-1:0] design_track_job;
  sdw_track_job_t [N_JOBS-1:0] mutant_track_job;
  sdw_track_clear_t design_track_clear;
  sdw_track_clear_t mutant_track_clear;

  // Start from reset
  logic started_q = 1'b0;

  always @(posedge clk) started_q <= 1'b1;
  always @* if (!started_q) assume (!rst_n);

  // Note the entries granted since the last reset
  logic [N_JOBS-1:0] granted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      granted_q <= '0;
    end else begin
      for (int j = 0; j < N_JOBS; j++) begin
        if (u_design.grant && u_design.alloc_ptr_q == JOB_W'(j)) granted_q[j] <= 1'b1;
      end
    end
  end

  sdw_sched u_design (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ingest_sched_alloc_req  (ingest_sched_alloc_req),
      .sched_ingest_alloc_gnt  (design_out.sched_ingest_alloc_gnt),
      .sched_ingest_alloc_slot (design_out.sched_ingest_alloc_slot),
      .sched_ingest_alloc_seq  (design_out.sched_ingest_alloc_seq),
      .sched_ingest_alloc_bank (design_out.sched_ingest_alloc_bank),
      .ingest_sched_hdr_valid  (ingest_sched_hdr_valid),
      .ingest_sched_hdr        (ingest_sched_hdr),
      .ingest_sched_close_valid(ingest_sched_close_valid),
      .ingest_sched_close_slot (ingest_sched_close_slot),
      .drift_sched_evt_valid   (drift_sched_evt_valid),
      .drift_sched_evt         (drift_sched_evt),
      .cov_sched_end_valid     (cov_sched_end_valid),
      .cov_sched_end           (cov_sched_end),
      .ctx_sched_evt_valid     (ctx_sched_evt_valid),
      .ctx_sched_evt           (ctx_sched_evt),
      .sched_all_desc          (design_out.sched_all_desc),
      .sched_track_job         (design_track_job),
      .sched_track_clear       (design_track_clear),
      .sched_wr_head_valid     (design_out.sched_wr_head_valid),
      .sched_wr_head_slot      (design_out.sched_wr_head_slot),
      .sched_wr_head_desc      (design_out.sched_wr_head_desc),
      .sched_wr_head_stat      (design_out.sched_wr_head_stat),
      .wr_sched_issue          (wr_sched_issue),
      .wr_sched_retire         (wr_sched_retire),
      .sched_all_abort         (design_out.sched_all_abort),
      .cfg_sched_ctrl          (cfg_sched_ctrl),
      .sched_cfg_stat          (design_out.sched_cfg_stat)
  );

  sdw_sched_mutant u_mutant (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ingest_sched_alloc_req  (ingest_sched_alloc_req),
      .sched_ingest_alloc_gnt  (mutant_out.sched_ingest_alloc_gnt),
      .sched_ingest_alloc_slot (mutant_out.sched_ingest_alloc_slot),
      .sched_ingest_alloc_seq  (mutant_out.sched_ingest_alloc_seq),
      .sched_ingest_alloc_bank (mutant_out.sched_ingest_alloc_bank),
      .ingest_sched_hdr_valid  (ingest_sched_hdr_valid),
      .ingest_sched_hdr        (ingest_sched_hdr),
      .ingest_sched_close_valid(ingest_sched_close_valid),
      .ingest_sched_close_slot (ingest_sched_close_slot),
      .drift_sched_evt_valid   (drift_sched_evt_valid),
      .drift_sched_evt         (drift_sched_evt),
      .cov_sched_end_valid     (cov_sched_end_valid),
      .cov_sched_end           (cov_sched_end),
      .ctx_sched_evt_valid     (ctx_sched_evt_valid),
      .ctx_sched_evt           (ctx_sched_evt),
      .sched_all_desc          (mutant_out.sched_all_desc),
      .sched_track_job         (mutant_track_job),
      .sched_track_clear       (mutant_track_clear),
      .sched_wr_head_valid     (mutant_out.sched_wr_head_valid),
      .sched_wr_head_slot      (mutant_out.sched_wr_head_slot),
      .sched_wr_head_desc      (mutant_out.sched_wr_head_desc),
      .sched_wr_head_stat      (mutant_out.sched_wr_head_stat),
      .wr_sched_issue          (wr_sched_issue),
      .wr_sched_retire         (wr_sched_retire),
      .sched_all_abort         (mutant_out.sched_all_abort),
      .cfg_sched_ctrl          (cfg_sched_ctrl),
      .sched_cfg_stat          (mutant_out.sched_cfg_stat)
  );

  // Compare every output, the track view of each entry once it has been granted since reset and
  // the slot of each clear request
  always @* begin
    if (started_q) begin
      assert (design_out == mutant_out);
      assert (design_track_clear.valid == mutant_track_clear.valid);
      for (int j = 0; j < N_JOBS; j++) begin
        if (granted_q[j]) assert (design_track_job[j] == mutant_track_job[j]);
        if (design_track_clear.valid[j])
          assert (design_track_clear.index[j] == mutant_track_clear.index[j]);
      end
    end
  end

  // Relate the state of the two copies
  // Every register but the track view is the same in both, an entry that has not been granted
  // since reset is neither valid nor asking for a clear, and the track view of a granted entry is
  // the same. These invariants make the outputs provable by k-induction.
  always @* begin
    if (started_q) begin
      assert (u_design.desc_q == u_mutant.desc_q);
      assert (u_design.stat_q == u_mutant.stat_q);
      assert (u_design.valid_q == u_mutant.valid_q);
      assert (u_design.closed_q == u_mutant.closed_q);
      assert (u_design.solve_q == u_mutant.solve_q);
      assert (u_design.aborted_q == u_mutant.aborted_q);
      assert (u_design.issued_q == u_mutant.issued_q);
      assert (u_design.alloc_ptr_q == u_mutant.alloc_ptr_q);
      assert (u_design.head_ptr_q == u_mutant.head_ptr_q);
      assert (u_design.seq_q == u_mutant.seq_q);
      assert (u_design.pkt_open_q == u_mutant.pkt_open_q);
      assert (u_design.abort_q == u_mutant.abort_q);
      assert (u_design.settle_q == u_mutant.settle_q);
      assert (u_design.track_clear_q == u_mutant.track_clear_q);
      for (int j = 0; j < N_JOBS; j++) begin
        if (!granted_q[j]) begin
          assert (!u_design.valid_q[j]);
          assert (!u_design.track_clear_q[j]);
        end
        if (granted_q[j]) assert (u_design.track_job_q[j] == u_mutant.track_job_q[j]);
      end
    end
  end

endmodule
