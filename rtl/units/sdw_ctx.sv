// Per-tag context store

module sdw_ctx
  import sdw_pkg::*;
#(
    parameter int unsigned TICK_CYCLES = CTX_TICK_CYCLES,
    parameter int unsigned SWEEP_LOG2  = CTX_SWEEP_LOG2,
    parameter int unsigned MATRIX_N    = N_ELEM
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        sched_all_abort,
    input  logic                        rvt_ctx_valid,
    output logic                        ctx_rvt_ready,
    input  sdw_mat_beat_t               rvt_ctx_beat,
    input  sdw_job_desc_t [ N_JOBS-1:0] sched_all_desc,
    input  sdw_bank_tab_t [N_BANKS-1:0] cfg_all_tab,
    input  logic                        cfg_ctx_epoch_wrap,
    input  logic                        cfg_ctx_epoch_zero,
    output logic                        ctx_jac_valid,
    input  logic                        jac_ctx_ready,
    output sdw_jac_in_t                 ctx_jac_beat,
    output logic                        ctx_sched_evt_valid,
    output sdw_ctx_evt_t                ctx_sched_evt
);

  localparam int unsigned TRACE_W = MANT_W + 5;
  localparam int unsigned ENTRIES = MATRIX_N * (MATRIX_N + 1) / 2;
  localparam int unsigned BEATS = (ENTRIES + MAT_LANES - 1) / MAT_LANES;
  localparam int unsigned BEAT_W = (BEATS > 1) ? $clog2(BEATS) : 1;
  localparam int unsigned N_DIAG = MATRIX_N;
  localparam int unsigned TRACE_LEVELS = $clog2(N_DIAG);
  localparam int unsigned LEVEL_W = $clog2(TRACE_LEVELS + 1);

  typedef enum logic [2:0] {
    F_FILL,
    F_START,
    F_LOOKUP,
    F_READ,
    F_WAIT,
    F_HELD
  } front_state_e;

  // Entry index of diagonal i
  function automatic int unsigned diag_index(input int unsigned i);
    return MATRIX_N * i - (i * (i - 1)) / 2;
  endfunction

  // Keep the trace tree and the merge step counter in range
  if (MATRIX_N < 2 || MATRIX_N > N_ELEM || (1 << TRACE_LEVELS) != MATRIX_N) begin : g_bad_size
    $error("sdw_ctx: MATRIX_N must be a power of two from 2 to N_ELEM");
  end

  front_state_e front_state_q;
  logic fill_enable_q;
  logic [BEAT_W-1:0] in_count_q;

  // Input buffer and front job
  logic [BEATS-1:0][MAT_LANES-1:0][MANT_W-1:0] packet_q;
  sdw_job_tag_t front_tag_q;
  logic signed [EXP_W-1:0] front_exponent_q;
  logic [SNAP_W-1:0] front_n_snap_q;
  logic [FORGET_W-1:0] front_forget_q;
  logic [SCALE_W-1:0] front_scale_q;
  logic [CTX_INDEX_W-1:0] front_index_q;
  logic front_restart_q;
  logic front_solve_q;
  logic [COUNT_W-1:0] front_count_q;
  logic signed [TRACE_LEVELS:0][N_DIAG-1:0][TRACE_W-1:0] trace_tree_q;
  logic [LEVEL_W-1:0] trace_age_q;

  // Back job event fields
  logic [JOB_W-1:0] back_slot_q;
  logic back_restart_q;
  logic back_solve_q;
  logic [COUNT_W-1:0] back_count_q;

  // Unit connections
  logic accept;
  logic last_beat;
  sdw_job_desc_t front_desc;
  logic lookup_start;
  logic lookup_commit;
  logic [CTX_INDEX_W-1:0] lookup_index;
  logic lookup_restart;
  logic lookup_solve;
  logic [COUNT_W-1:0] lookup_count;
  logic read_issue;
  logic read_ok;
  logic merge_start;
  logic packet_free;
  logic back_busy;
  logic [CTX_INDEX_W-1:0] back_index;
  logic write_last;
  logic written;
  logic drop_front_valid;
  logic drop_back_valid;
  logic [CTX_INDEX_W-1:0] drop_back_index;
  logic front_pinned;

  // Accept the packet matrix
  assign ctx_rvt_ready = fill_enable_q && (front_state_q == F_FILL);
  assign accept = ctx_rvt_ready && rvt_ctx_valid;
  assign last_beat = accept && (in_count_q == BEAT_W'(BEATS - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_enable_q <= 1'b0;
    end else begin
      fill_enable_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      packet_q[in_count_q] <= rvt_ctx_beat.val;
    end
    if (accept && in_count_q == '0) begin
      front_tag_q      <= rvt_ctx_beat.tag;
      front_exponent_q <= rvt_ctx_beat.exponent;
      front_n_snap_q   <= rvt_ctx_beat.n_snap;
    end
  end

  // Sequence the front job
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_state_q <= F_FILL;
      in_count_q    <= '0;
    end else if (sched_all_abort) begin
      front_state_q <= F_FILL;
      in_count_q    <= '0;
    end else begin
      unique case (front_state_q)
        F_FILL: begin
          if (accept) begin
            in_count_q <= in_count_q + 1'b1;
          end
          if (last_beat) begin
            front_state_q <= F_START;
            in_count_q    <= '0;
          end
        end
        F_START:  front_state_q <= F_LOOKUP;
        F_LOOKUP: if (lookup_commit) front_state_q <= F_READ;
        F_READ:   if (read_issue) front_state_q <= F_WAIT;
        F_WAIT:   if (merge_start) front_state_q <= F_HELD;
        F_HELD:   if (packet_free) front_state_q <= F_FILL;
        default:  front_state_q <= F_FILL;
      endcase
    end
  end

  // Read the job's descriptor and channel scale
  assign front_desc   = sched_all_desc[front_tag_q.slot];
  assign lookup_start = (front_state_q == F_START) && !sched_all_abort;

  always_ff @(posedge clk) begin
    if (lookup_start) begin
      front_forget_q <= front_desc.param.forget_shift;
      front_scale_q  <= cfg_all_tab[front_desc.bank].scale[front_desc.hdr.channel];
    end
    if (lookup_commit) begin
      front_index_q   <= lookup_index;
      front_restart_q <= lookup_restart;
      front_solve_q   <= lookup_solve;
      front_count_q   <= lookup_count;
    end
  end

  // Sum the packet diagonal
  for (genvar i = 0; i < N_DIAG; i++) begin : g_trace_leaf
    localparam int unsigned ENTRY = diag_index(i);

    always_ff @(posedge clk) begin
      trace_tree_q[0][i] <= TRACE_W'(signed'(packet_q[ENTRY/MAT_LANES][ENTRY%MAT_LANES]));
    end
  end

  always_ff @(posedge clk) begin
    for (int level = 1; level <= TRACE_LEVELS; level++) begin
      for (int i = 0; i < (N_DIAG >> level); i++) begin
        trace_tree_q[level][i] <= trace_tree_q[level-1][2*i] + trace_tree_q[level-1][2*i+1];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trace_age_q <= '0;
    end else if (accept) begin
      trace_age_q <= '0;
    end else if (trace_age_q != LEVEL_W'(TRACE_LEVELS + 1)) begin
      trace_age_q <= trace_age_q + 1'b1;
    end
  end

  // Read the context when write-back leaves the RAM port free
  assign read_issue = (front_state_q == F_READ) && read_ok && !sched_all_abort;

  // Start the merge when the merge buffer is free
  assign merge_start = (front_state_q == F_WAIT) && !back_busy &&
      (trace_age_q == LEVEL_W'(TRACE_LEVELS + 1)) && !sched_all_abort;

  always_ff @(posedge clk) begin
    if (merge_start) begin
      back_slot_q    <= front_tag_q.slot;
      back_restart_q <= front_restart_q;
      back_solve_q   <= front_solve_q;
      back_count_q   <= front_count_q;
    end
  end

  // Pin the front job's context and drop it on abort
  assign front_pinned = (front_state_q == F_READ) || (front_state_q == F_WAIT);
  assign drop_front_valid = sched_all_abort && front_pinned;

  sdw_ctx_lookup #(
      .TICK_CYCLES(TICK_CYCLES),
      .SWEEP_LOG2 (SWEEP_LOG2)
  ) u_lookup (
      .clk               (clk),
      .rst_n             (rst_n),
      .sched_all_abort   (sched_all_abort),
      .cfg_ctx_epoch_wrap(cfg_ctx_epoch_wrap),
      .cfg_ctx_epoch_zero(cfg_ctx_epoch_zero),
      .lookup_start      (lookup_start),
      .lookup_addr       (front_desc.hdr.dev_addr),
      .lookup_epoch      (front_desc.epoch),
      .lookup_timestamp  (front_desc.hdr.timestamp),
      .lookup_age_limit  (front_desc.param.age_limit),
      .lookup_forget     (front_desc.param.forget_shift),
      .lookup_n_snap     (front_n_snap_q),
      .lookup_min_count  (front_desc.param.min_count),
      .lookup_force_acc  (front_desc.param.force_acc),
      .lookup_hold       (write_last),
      .pin_front_valid   (front_pinned),
      .pin_front_index   (front_index_q),
      .pin_back_valid    (back_busy),
      .pin_back_index    (back_index),
      .drop_front_valid  (drop_front_valid),
      .drop_front_index  (front_index_q),
      .drop_back_valid   (drop_back_valid),
      .drop_back_index   (drop_back_index),
      .lookup_commit     (lookup_commit),
      .lookup_index      (lookup_index),
      .lookup_restart    (lookup_restart),
      .lookup_solve      (lookup_solve),
      .lookup_count      (lookup_count)
  );

  sdw_ctx_merge #(
      .MATRIX_N(MATRIX_N)
  ) u_merge (
      .clk            (clk),
      .rst_n          (rst_n),
      .sched_all_abort(sched_all_abort),
      .merge_start    (merge_start),
      .merge_index    (front_index_q),
      .merge_merge    (!front_restart_q),
      .merge_solve    (front_solve_q),
      .merge_forget   (front_forget_q),
      .merge_count    (front_count_q),
      .merge_scale    (front_scale_q),
      .merge_tag      (front_tag_q),
      .packet_exponent(front_exponent_q),
      .packet_trace   (trace_tree_q[TRACE_LEVELS][0]),
      .packet_entries (packet_q),
      .read_issue     (read_issue),
      .read_index     (front_index_q),
      .read_ok        (read_ok),
      .packet_free    (packet_free),
      .back_busy      (back_busy),
      .back_index     (back_index),
      .write_last     (write_last),
      .written        (written),
      .drop_back_valid(drop_back_valid),
      .drop_back_index(drop_back_index),
      .ctx_jac_valid  (ctx_jac_valid),
      .jac_ctx_ready  (jac_ctx_ready),
      .ctx_jac_beat   (ctx_jac_beat)
  );

  // Register the lookup and written events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_sched_evt_valid <= 1'b0;
      ctx_sched_evt       <= '0;
    end else begin
      ctx_sched_evt_valid <= lookup_commit || written;
      if (lookup_commit) begin
        ctx_sched_evt <= '{
            slot: front_tag_q.slot,
            kind: CTX_EVT_LOOKUP,
            restart: lookup_restart,
            solve_job: lookup_solve,
            count: lookup_count,
            index: lookup_index
        };
      end else if (written) begin
        ctx_sched_evt <= '{
            slot: back_slot_q,
            kind: CTX_EVT_WRITTEN,
            restart: back_restart_q,
            solve_job: back_solve_q,
            count: back_count_q,
            index: '0
        };
      end
    end
  end

endmodule
