// Job table

module sdw_sched
  import sdw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic             ingest_sched_alloc_req,
    output logic             sched_ingest_alloc_gnt,
    output logic [JOB_W-1:0] sched_ingest_alloc_slot,
    output logic [SEQ_W-1:0] sched_ingest_alloc_seq,
    output logic             sched_ingest_alloc_bank,

    input logic                       ingest_sched_hdr_valid,
    input sdw_hdr_evt_t               ingest_sched_hdr,
    input logic                       ingest_sched_close_valid,
    input logic           [JOB_W-1:0] ingest_sched_close_slot,
    input logic                       drift_sched_evt_valid,
    input sdw_drift_evt_t             drift_sched_evt,
    input logic                       cov_sched_end_valid,
    input sdw_end_evt_t               cov_sched_end,
    input logic                       ctx_sched_evt_valid,
    input sdw_ctx_evt_t               ctx_sched_evt,

    output sdw_job_desc_t    [N_JOBS-1:0] sched_all_desc,
    output sdw_track_job_t   [N_JOBS-1:0] sched_track_job,
    output sdw_track_clear_t              sched_track_clear,

    output logic                      sched_wr_head_valid,
    output logic          [JOB_W-1:0] sched_wr_head_slot,
    output sdw_job_desc_t             sched_wr_head_desc,
    output sdw_job_stat_t             sched_wr_head_stat,
    input  logic                      wr_sched_issue,
    input  logic                      wr_sched_retire,

    output logic sched_all_abort,

    input  sdw_ctrl_t       cfg_sched_ctrl,
    output sdw_sched_stat_t sched_cfg_stat
);

  localparam int unsigned SETTLE_CYCLES = 64;
  localparam int unsigned SETTLE_W = $clog2(SETTLE_CYCLES + 1);
  localparam logic [7:0] ERR_STATUS_MIN = 8'h10;

  // Entry storage
  sdw_job_desc_t [  N_JOBS-1:0] desc_q;
  sdw_job_stat_t [  N_JOBS-1:0] stat_q;
  logic          [  N_JOBS-1:0] valid_q;
  logic          [  N_JOBS-1:0] closed_q;
  logic          [  N_JOBS-1:0] solve_q;
  logic          [  N_JOBS-1:0] aborted_q;
  logic          [  N_JOBS-1:0] issued_q;

  logic          [   JOB_W-1:0] alloc_ptr_q;
  logic          [   JOB_W-1:0] head_ptr_q;
  logic          [   SEQ_W-1:0] seq_q;
  logic                         pkt_open_q;
  logic                         abort_q;
  logic          [SETTLE_W-1:0] settle_q;

  logic                         accepting;
  logic          [  N_JOBS-1:0] queued;
  logic                         queue_full;
  logic                         grant;
  logic                         retire;
  logic          [     JOB_W:0] job_count;
  logic          [ N_BANKS-1:0] bank_busy;
  sdw_job_stat_t                head_stat;

  // Find the jobs whose matrix has not reached the Jacobi array
  always_comb begin
    for (int j = 0; j < N_JOBS; j++) begin
      queued[j] = valid_q[j] && !aborted_q[j] && !stat_q[j].ctx_written &&
          stat_q[j].state != JOB_FINAL;
    end
  end

  // Hold the grant while two jobs wait for the array. A third would wait behind two whole solves,
  // and a short packet then misses the latency limit.
  always_comb begin
    queue_full = 1'b0;
    for (int j = 0; j < N_JOBS; j++) begin
      for (int k = j + 1; k < N_JOBS; k++) begin
        if (queued[j] && queued[k]) queue_full = 1'b1;
      end
    end
  end

  // Decide whether a first beat may be granted
  // The open flag is left out of the grant, because ingest asks only between packets and the
  // flag clears a cycle after the TLAST. This lets a packet follow the one before without a gap.
  assign accepting = cfg_sched_ctrl.enable && !cfg_sched_ctrl.drain && !cfg_sched_ctrl.abort_pulse &&
      !cfg_sched_ctrl.hold && cfg_sched_ctrl.bank_valid && !valid_q[alloc_ptr_q] && !queue_full;
  assign grant = ingest_sched_alloc_req && accepting;
  assign retire = wr_sched_retire && valid_q[head_ptr_q];

  assign sched_ingest_alloc_gnt = grant;
  assign sched_ingest_alloc_slot = alloc_ptr_q;
  assign sched_ingest_alloc_seq = seq_q;
  assign sched_ingest_alloc_bank = cfg_sched_ctrl.bank;

  // Allocate, retire and track the open packet
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ptr_q <= '0;
      head_ptr_q  <= '0;
      seq_q       <= '0;
      pkt_open_q  <= 1'b0;
    end else begin
      if (grant) begin
        alloc_ptr_q <= alloc_ptr_q + 1'b1;
        seq_q       <= seq_q + 1'b1;
      end
      if (retire) begin
        head_ptr_q <= head_ptr_q + 1'b1;
      end
      if (grant) begin
        pkt_open_q <= 1'b1;
      end else if (ingest_sched_close_valid) begin
        pkt_open_q <= 1'b0;
      end
    end
  end

  // Register the abort pulse and count the settle time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q  <= 1'b0;
      settle_q <= '0;
    end else begin
      abort_q <= cfg_sched_ctrl.abort_pulse;
      if (abort_q) begin
        settle_q <= SETTLE_W'(SETTLE_CYCLES);
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 1'b1;
      end
    end
  end

  assign sched_all_abort = abort_q;

  // Track view of the entries
  sdw_track_job_t [N_JOBS-1:0] track_job_q;
  logic           [N_JOBS-1:0] track_clear_q;
  logic           [N_JOBS-1:0] abort_mark;
  logic           [N_JOBS-1:0] lookup_taken;

  // Pick the entries that the abort drops and the lookups taken this cycle
  // An issued head, and a head that retires in the abort cycle after a drop, keep their records.
  always_comb begin
    for (int j = 0; j < N_JOBS; j++) begin
      abort_mark[j] = abort_q && valid_q[j] &&
          !(head_ptr_q == JOB_W'(j) && (issued_q[j] || wr_sched_issue || retire)) &&
          !(grant && alloc_ptr_q == JOB_W'(j));
      lookup_taken[j] = ctx_sched_evt_valid && ctx_sched_evt.slot == JOB_W'(j) &&
          ctx_sched_evt.kind == CTX_EVT_LOOKUP && !aborted_q[j];
    end
  end

  // Update entry flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q   <= '0;
      closed_q  <= '0;
      solve_q   <= '0;
      aborted_q <= '0;
      issued_q  <= '0;
    end else begin
      for (int j = 0; j < N_JOBS; j++) begin
        if (grant && alloc_ptr_q == JOB_W'(j)) begin
          valid_q[j]   <= 1'b1;
          closed_q[j]  <= 1'b0;
          solve_q[j]   <= 1'b0;
          aborted_q[j] <= 1'b0;
          issued_q[j]  <= 1'b0;
        end else if (retire && head_ptr_q == JOB_W'(j)) begin
          valid_q[j]   <= 1'b0;
          aborted_q[j] <= 1'b0;
          issued_q[j]  <= 1'b0;
        end else begin
          if (ingest_sched_close_valid && ingest_sched_close_slot == JOB_W'(j)) begin
            closed_q[j] <= 1'b1;
          end
          if (ctx_sched_evt_valid && ctx_sched_evt.slot == JOB_W'(j) &&
              ctx_sched_evt.kind == CTX_EVT_LOOKUP && !aborted_q[j]) begin
            solve_q[j] <= ctx_sched_evt.solve_job;
          end
          if (wr_sched_issue && head_ptr_q == JOB_W'(j)) begin
            issued_q[j] <= 1'b1;
          end
          if (abort_mark[j]) begin
            aborted_q[j] <= 1'b1;
          end
        end
      end
    end
  end

  // Update descriptors, captured at the grant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_q <= '0;
    end else begin
      for (int j = 0; j < N_JOBS; j++) begin
        if (grant && alloc_ptr_q == JOB_W'(j)) begin
          desc_q[j].seq   <= seq_q;
          desc_q[j].bank  <= cfg_sched_ctrl.bank;
          desc_q[j].epoch <= cfg_sched_ctrl.epoch;
          desc_q[j].param <= cfg_sched_ctrl.param;
          desc_q[j].hdr   <= '0;
        end else if (ingest_sched_hdr_valid && ingest_sched_hdr.slot == JOB_W'(j)) begin
          desc_q[j].hdr <= ingest_sched_hdr.hdr;
        end
      end
    end
  end

  // Update status from unit events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_q <= '0;
    end else begin
      for (int j = 0; j < N_JOBS; j++) begin
        if (grant && alloc_ptr_q == JOB_W'(j)) begin
          stat_q[j]       <= '0;
          stat_q[j].state <= JOB_OPEN;
          stat_q[j].dual  <= cfg_sched_ctrl.dual;
        end else begin
          // Close the packet
          if (ingest_sched_close_valid && ingest_sched_close_slot == JOB_W'(j) &&
              stat_q[j].state == JOB_OPEN) begin
            stat_q[j].state <= JOB_RUN;
          end

          // Take datapath events of live jobs
          // A lookup event in the abort cycle is still taken, because aborted_q is set at the end
          // of that cycle, so ctx_lookup marks exactly the lookups that committed before the abort.
          if (!aborted_q[j]) begin
            if (drift_sched_evt_valid && drift_sched_evt.slot == JOB_W'(j)) begin
              stat_q[j].offset_step <= drift_sched_evt.offset_step;
              stat_q[j].ref_outside <= drift_sched_evt.ref_outside;
            end
            if (cov_sched_end_valid && cov_sched_end.slot == JOB_W'(j)) begin
              stat_q[j].n_snap <= cov_sched_end.n_snap;
              if (cov_sched_end.status != ST_OK) begin
                stat_q[j].status <= cov_sched_end.status;
                stat_q[j].state  <= JOB_FINAL;
              end
            end
            if (ctx_sched_evt_valid && ctx_sched_evt.slot == JOB_W'(j) &&
                ctx_sched_evt.kind == CTX_EVT_LOOKUP) begin
              stat_q[j].ctx_restart <= ctx_sched_evt.restart;
              stat_q[j].ctx_lookup  <= 1'b1;
              stat_q[j].count       <= ctx_sched_evt.count;
              if (ctx_sched_evt.solve_job) begin
                stat_q[j].state <= JOB_SOLVE;
              end
            end
          end

          // Record a completed write-back, also after an abort
          if (ctx_sched_evt_valid && ctx_sched_evt.slot == JOB_W'(j) &&
              ctx_sched_evt.kind == CTX_EVT_WRITTEN) begin
            stat_q[j].ctx_written <= 1'b1;
            if (!solve_q[j] && !aborted_q[j]) begin
              stat_q[j].status <= ST_ACCUMULATED;
              stat_q[j].state  <= JOB_FINAL;
            end
          end
        end
      end
    end
  end

  // Keep the track parameters from the grant and the context slot from the lookup
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_job_q <= '0;
    end else begin
      for (int j = 0; j < N_JOBS; j++) begin
        if (grant && alloc_ptr_q == JOB_W'(j)) begin
          track_job_q[j].param <= cfg_sched_ctrl.track;
          track_job_q[j].index <= '0;
        end else if (lookup_taken[j]) begin
          track_job_q[j].index <= ctx_sched_evt.index;
        end
      end
    end
  end

  // Ask track to clear the slots of aborted jobs that were looked up
  // A lookup event of the abort cycle counts, because its job is marked aborted at the same edge.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_clear_q <= '0;
    end else begin
      for (int j = 0; j < N_JOBS; j++) begin
        track_clear_q[j] <= abort_mark[j] && (stat_q[j].ctx_lookup || lookup_taken[j]);
      end
    end
  end

  assign sched_track_job = track_job_q;

  always_comb begin
    sched_track_clear.valid = track_clear_q;
    for (int j = 0; j < N_JOBS; j++) begin
      sched_track_clear.index[j] = track_job_q[j].index;
    end
  end

  // Present entries, with aborted ones overridden
  always_comb begin
    for (int j = 0; j < N_JOBS; j++) begin
      sched_all_desc[j] = desc_q[j];
    end
    head_stat = stat_q[head_ptr_q];

    // Keep only the context flags of an aborted job
    if (aborted_q[head_ptr_q]) begin
      head_stat.status      = ST_ABORTED;
      head_stat.state       = (settle_q == '0 && closed_q[head_ptr_q]) ? JOB_FINAL : JOB_RUN;
      head_stat.n_snap      = '0;
      head_stat.ctx_restart = 1'b0;
      head_stat.offset_step = '0;
      head_stat.ref_outside = 1'b0;
      head_stat.count       = '0;
    end
  end

  assign sched_wr_head_valid = valid_q[head_ptr_q];
  assign sched_wr_head_slot  = head_ptr_q;
  assign sched_wr_head_desc  = desc_q[head_ptr_q];
  assign sched_wr_head_stat  = head_stat;

  // Count jobs and banks in use
  always_comb begin
    job_count = '0;
    bank_busy = '0;
    for (int j = 0; j < N_JOBS; j++) begin
      if (valid_q[j]) begin
        job_count = job_count + 1'b1;
        bank_busy[desc_q[j].bank] = 1'b1;
      end
    end
  end

  // Report to the register file
  always_comb begin
    sched_cfg_stat = '0;
    sched_cfg_stat.accepting = accepting && !pkt_open_q;
    sched_cfg_stat.drained = cfg_sched_ctrl.drain && !pkt_open_q && (valid_q == '0);
    sched_cfg_stat.stopped = (aborted_q != '0) || (settle_q != '0);
    sched_cfg_stat.pkt_open = pkt_open_q;
    sched_cfg_stat.jobs = job_count;
    sched_cfg_stat.bank_busy = bank_busy;
    sched_cfg_stat.granted = grant;
    sched_cfg_stat.retired = retire;
    sched_cfg_stat.retired_err = retire && head_stat.state == JOB_FINAL &&
        head_stat.status >= ERR_STATUS_MIN;
  end

endmodule
