// Job table checker

module sdw_sched_chk
  import sdw_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        sched_ingest_alloc_gnt,
    input logic                        ingest_sched_alloc_req,
    input logic                        ingest_sched_hdr_valid,
    input sdw_hdr_evt_t                ingest_sched_hdr,
    input logic                        ingest_sched_close_valid,
    input logic           [ JOB_W-1:0] ingest_sched_close_slot,
    input logic                        drift_sched_evt_valid,
    input sdw_drift_evt_t              drift_sched_evt,
    input logic                        cov_sched_end_valid,
    input sdw_end_evt_t                cov_sched_end,
    input logic                        ctx_sched_evt_valid,
    input sdw_ctx_evt_t                ctx_sched_evt,
    input logic                        sched_wr_head_valid,
    input logic                        wr_sched_issue,
    input logic                        wr_sched_retire,
    input logic                        sched_all_abort,
    input sdw_ctrl_t                   cfg_sched_ctrl,
    input logic           [N_JOBS-1:0] valid_q,
    input logic           [ JOB_W-1:0] alloc_ptr_q,
    input logic           [ JOB_W-1:0] head_ptr_q,
    input logic                        pkt_open_q,
    input sdw_job_desc_t  [N_JOBS-1:0] desc_q,
    input sdw_job_stat_t  [N_JOBS-1:0] stat_q,
    input logic           [N_JOBS-1:0] aborted_q,
    input sdw_job_stat_t               head_stat,

    input sdw_track_job_t   [N_JOBS-1:0] sched_track_job,
    input sdw_track_clear_t              sched_track_clear
);

  localparam int unsigned TALLY_W = 8;

  logic [TALLY_W-1:0]                    granted_q;
  logic [TALLY_W-1:0]                    retired_q;
  logic [    JOB_W:0]                    valid_count;
  logic [    JOB_W:0]                    span;
  logic                                  table_ok;
  logic                                  epoch_ok;

  // Track clears against the abort and the lookups
  logic [ N_JOBS-1:0]                    aborted_prev_q;
  logic                                  abort_prev_q;
  logic [ N_JOBS-1:0][TRACK_INDEX_W-1:0] lookup_index_q;
  logic [ N_JOBS-1:0]                    newly_aborted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aborted_prev_q <= '0;
      abort_prev_q   <= 1'b0;
      lookup_index_q <= '0;
    end else begin
      aborted_prev_q <= aborted_q;
      abort_prev_q   <= sched_all_abort;
      for (int j = 0; j < N_JOBS; j++) begin
        if (sched_ingest_alloc_gnt && alloc_ptr_q == JOB_W'(j)) begin
          lookup_index_q[j] <= '0;
        end else if (ctx_sched_evt_valid && ctx_sched_evt.slot == JOB_W'(j) &&
                     ctx_sched_evt.kind == CTX_EVT_LOOKUP && !aborted_q[j]) begin
          lookup_index_q[j] <= ctx_sched_evt.index;
        end
      end
    end
  end

  assign newly_aborted = aborted_q & ~aborted_prev_q;

  // Tally grants and retirements
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      granted_q <= '0;
      retired_q <= '0;
    end else begin
      if (sched_ingest_alloc_gnt) begin
        granted_q <= granted_q + 1'b1;
      end
      if (wr_sched_retire) begin
        retired_q <= retired_q + 1'b1;
      end
    end
  end

  // Work out the table invariants
  always_comb begin
    valid_count = '0;
    epoch_ok = 1'b1;
    for (int j = 0; j < N_JOBS; j++) begin
      if (valid_q[j]) begin
        valid_count = valid_count + 1'b1;
        if (desc_q[j].bank == cfg_sched_ctrl.bank) begin
          epoch_ok = epoch_ok && cfg_sched_ctrl.bank_valid && desc_q[j].epoch == cfg_sched_ctrl.epoch;
        end else begin
          epoch_ok = epoch_ok && cfg_sched_ctrl.bank_valid &&
              desc_q[j].epoch == cfg_sched_ctrl.epoch - 1'b1;
        end
      end
    end
    span = (valid_q == '1) ? (JOB_W + 1)'(N_JOBS) : {1'b0, alloc_ptr_q - head_ptr_q};
    table_ok = (valid_count == span) && (valid_count == '0 || valid_q[head_ptr_q]);
  end

`ifdef FORMAL
  // One record per accepted packet
  always @(posedge clk)
    if (rst_n)
      assert (TALLY_W'(granted_q - retired_q) == TALLY_W'(valid_count));
  always @(posedge clk) if (rst_n) assert (!wr_sched_retire || sched_wr_head_valid);
  always @(posedge clk) if (rst_n) assert (!sched_ingest_alloc_gnt || !valid_q[alloc_ptr_q]);
  always @(posedge clk) if (rst_n) assert (table_ok);

  // No job reads two epochs
  always @(posedge clk) if (rst_n) assert (epoch_ok);

  // Clear tracks only after an abort, exactly for the aborted jobs that were looked up
  always @(posedge clk) if (rst_n) assert (sched_track_clear.valid == '0 || abort_prev_q);
  always @(posedge clk)
    if (rst_n)
      assert ((sched_track_clear.valid & ~(valid_q & aborted_q)) == '0);
  always @(posedge clk)
    if (rst_n)
      for (int j = 0; j < N_JOBS; j++) assert (!sched_track_clear.valid[j] || stat_q[j].ctx_lookup);
  always @(posedge clk)
    if (rst_n)
      for (int j = 0; j < N_JOBS; j++)
        assert (!(newly_aborted[j] && stat_q[j].ctx_lookup) || sched_track_clear.valid[j]);
`else
  // One record per accepted packet
  a_tally :
  assert property (@(posedge clk) disable iff (!rst_n)
      TALLY_W'(granted_q - retired_q) == TALLY_W'(valid_count))
  else $error("grants minus retirements differ from the table occupancy");

  a_retire_head :
  assert property (@(posedge clk) disable iff (!rst_n) wr_sched_retire |-> sched_wr_head_valid)
  else $error("retire without a head entry");

  a_issue_head :
  assert property (@(posedge clk) disable iff (!rst_n) wr_sched_issue |-> sched_wr_head_valid)
  else $error("issue without a head entry");

  a_grant_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_ingest_alloc_gnt |-> !valid_q[alloc_ptr_q] && ingest_sched_alloc_req)
  else $error("grant of a busy entry");

  a_grant_allowed :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_ingest_alloc_gnt |-> cfg_sched_ctrl.enable && !cfg_sched_ctrl.drain &&
      !cfg_sched_ctrl.hold && cfg_sched_ctrl.bank_valid &&
      (!pkt_open_q || ingest_sched_close_valid))
  else $error("grant while acceptance is closed");

  // Count the live jobs whose matrix has not reached the Jacobi array
  logic [JOB_W:0] array_wait;

  always_comb begin
    array_wait = '0;
    for (int j = 0; j < N_JOBS; j++) begin
      if (valid_q[j] && !aborted_q[j] && !stat_q[j].ctx_written && stat_q[j].state != JOB_FINAL) begin
        array_wait = array_wait + 1'b1;
      end
    end
  end

  a_grant_array_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_ingest_alloc_gnt |-> array_wait < (JOB_W + 1)'(2))
  else $error("grant while two jobs wait for the Jacobi array");

  // Grant nothing from an abort to the next ENABLE
  logic stopped_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stopped_q <= 1'b0;
    end else if (cfg_sched_ctrl.abort_pulse) begin
      stopped_q <= 1'b1;
    end else if (cfg_sched_ctrl.enable) begin
      stopped_q <= 1'b0;
    end
  end

  a_no_grant_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      (stopped_q || cfg_sched_ctrl.abort_pulse) && !cfg_sched_ctrl.enable |->
      !sched_ingest_alloc_gnt)
  else $error("grant between an abort and the next ENABLE");

  a_table_order :
  assert property (@(posedge clk) disable iff (!rst_n) table_ok)
  else $error("valid entries are not contiguous from the head");

  // No job reads two epochs
  a_epoch :
  assert property (@(posedge clk) disable iff (!rst_n) epoch_ok)
  else $error("a job carries an epoch other than that of its bank");

  a_abort_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) sched_all_abort |=> !sched_all_abort)
  else $error("abort longer than one cycle");

  // Events only for live entries
  a_hdr_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingest_sched_hdr_valid |-> valid_q[ingest_sched_hdr.slot])
  else $error("header event for a free entry");

  a_close_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingest_sched_close_valid |-> valid_q[ingest_sched_close_slot] && pkt_open_q)
  else $error("close event for a free entry or with no packet open");

  a_drift_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      drift_sched_evt_valid |-> valid_q[drift_sched_evt.slot])
  else $error("drift event for a free entry");

  a_end_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      cov_sched_end_valid |-> valid_q[cov_sched_end.slot])
  else $error("cov end event for a free entry");

  a_ctx_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_sched_evt_valid |-> valid_q[ctx_sched_evt.slot])
  else $error("ctx event for a free entry");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {sched_ingest_alloc_gnt, sched_wr_head_valid, sched_all_abort}
  ))
  else $error("job table control is X");

  // Carry DUAL from the grant and REF_OUTSIDE from the drift event
  for (genvar j = 0; j < N_JOBS; j++) begin : g_flags
    a_dual_grant :
    assert property (@(posedge clk) disable iff (!rst_n)
        sched_ingest_alloc_gnt && alloc_ptr_q == JOB_W'(j) |=>
        stat_q[j].dual == $past(
        cfg_sched_ctrl.dual
    ) && !stat_q[j].ref_outside)
    else $error("job %0d did not take DUAL at its grant", j);

    a_dual_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid_q[j] && !(sched_ingest_alloc_gnt && alloc_ptr_q == JOB_W'(j)) |=> $stable(
        stat_q[j].dual
    ))
    else $error("DUAL of job %0d changed after its grant", j);

    a_dual_active :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid_q[j] && desc_q[j].bank == cfg_sched_ctrl.bank |->
        stat_q[j].dual == cfg_sched_ctrl.dual)
    else $error("job %0d of the active bank carries another DUAL", j);

    a_ref_outside :
    assert property (@(posedge clk) disable iff (!rst_n)
        drift_sched_evt_valid && drift_sched_evt.slot == JOB_W'(j) && !aborted_q[j] |=>
        stat_q[j].ref_outside == $past(
        drift_sched_evt.ref_outside
    ))
    else $error("job %0d did not take REF_OUTSIDE from its drift event", j);
  end

  a_aborted_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      aborted_q[head_ptr_q] |-> !head_stat.ref_outside &&
      head_stat.dual == stat_q[head_ptr_q].dual)
  else $error("ABORTED head keeps REF_OUTSIDE or loses DUAL");

  // Clear tracks only in the cycle after an abort
  a_track_clear_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n) sched_track_clear.valid != '0 |-> $past(
      sched_all_abort
  ))
  else $error("track clear outside the cycle after an abort");

  for (genvar j = 0; j < N_JOBS; j++) begin : g_track
    // Clear only aborted jobs whose lookup was made
    a_track_clear_aborted :
    assert property (@(posedge clk) disable iff (!rst_n)
        sched_track_clear.valid[j] |-> valid_q[j] && aborted_q[j] && stat_q[j].ctx_lookup)
    else $error("track clear of job %0d, which is not aborted or was not looked up", j);

    a_track_clear_every :
    assert property (@(posedge clk) disable iff (!rst_n)
        newly_aborted[j] && stat_q[j].ctx_lookup |-> sched_track_clear.valid[j])
    else $error("job %0d aborted after its lookup without a track clear", j);

    a_track_clear_index :
    assert property (@(posedge clk) disable iff (!rst_n)
        sched_track_clear.valid[j] |-> sched_track_clear.index[j] == lookup_index_q[j])
    else $error("track clear of job %0d names another context slot than its lookup", j);

    // Keep the track parameters of the grant and the slot of the lookup
    a_track_param_grant :
    assert property (@(posedge clk) disable iff (!rst_n)
        sched_ingest_alloc_gnt && alloc_ptr_q == JOB_W'(j) |=>
        sched_track_job[j].param == $past(
        cfg_sched_ctrl.track
    ))
    else $error("job %0d did not take the track parameters at its grant", j);

    a_track_param_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid_q[j] && !(sched_ingest_alloc_gnt && alloc_ptr_q == JOB_W'(j)) |=> $stable(
        sched_track_job[j].param
    ))
    else $error("track parameters of job %0d changed after its grant", j);

    a_track_index :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid_q[j] && stat_q[j].ctx_lookup |-> sched_track_job[j].index == lookup_index_q[j])
    else $error("job %0d shows another context slot than its lookup", j);
  end
`endif

endmodule

bind sdw_sched sdw_sched_chk u_sdw_sched_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .sched_ingest_alloc_gnt  (sched_ingest_alloc_gnt),
    .ingest_sched_alloc_req  (ingest_sched_alloc_req),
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
    .sched_wr_head_valid     (sched_wr_head_valid),
    .wr_sched_issue          (wr_sched_issue),
    .wr_sched_retire         (wr_sched_retire),
    .sched_all_abort         (sched_all_abort),
    .cfg_sched_ctrl          (cfg_sched_ctrl),
    .valid_q                 (valid_q),
    .alloc_ptr_q             (alloc_ptr_q),
    .head_ptr_q              (head_ptr_q),
    .pkt_open_q              (pkt_open_q),
    .desc_q                  (desc_q),
    .stat_q                  (stat_q),
    .aborted_q               (aborted_q),
    .head_stat               (head_stat),
    .sched_track_job         (sched_track_job),
    .sched_track_clear       (sched_track_clear)
);
