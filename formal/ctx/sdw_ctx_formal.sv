// Context store proof top

module sdw_ctx_formal
  import sdw_pkg::*;
#(
    parameter int unsigned TICK_CYCLES = 2,
    parameter int unsigned SWEEP_LOG2  = 5,
    parameter int unsigned TAG_ID_W    = 3,
    parameter int unsigned MATRIX_N    = 4
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       sched_all_abort,
    input logic                                       rvt_ctx_valid,
    input sdw_mat_beat_t                              rvt_ctx_beat,
    input logic          [  N_JOBS-1:0][TAG_ID_W-1:0] job_tag,
    input logic          [  N_JOBS-1:0]               job_epoch_old,
    input logic          [  N_JOBS-1:0]               job_epoch_odd,
    input logic          [  N_JOBS-1:0]               job_force_acc,
    input logic                                       cfg_ctx_epoch_wrap,
    input logic                                       cfg_ctx_epoch_zero,
    input logic                                       jac_ctx_ready,
    input logic          [TAG_ID_W-1:0]               watch_tag
);

  // Sequencer encodings
  localparam logic [2:0] F_LOOKUP = 3'd2;
  localparam logic [2:0] F_READ = 3'd3;
  localparam logic [2:0] F_WAIT = 3'd4;
  localparam logic [2:0] F_HELD = 3'd5;
  localparam logic [2:0] L_IDLE = 3'd0;
  localparam logic [2:0] L_COMPARE = 3'd2;
  localparam logic [2:0] L_STALE = 3'd3;
  localparam logic [2:0] L_COMMIT = 3'd4;
  localparam logic [2:0] M_IDLE = 3'd0;
  localparam logic [2:0] M_PREP = 3'd1;
  localparam logic [2:0] M_DIAG = 3'd2;
  localparam logic [2:0] M_ENTRY = 3'd3;
  localparam logic [2:0] M_TRACE = 3'd4;
  localparam logic [2:0] M_DIVIDE = 3'd5;
  localparam logic [2:0] M_WRITE = 3'd6;

  // Merge timing and matrix shape
  localparam int unsigned RESULT_LAT = 6;
  localparam int unsigned SUM_LAT = 4;
  localparam int unsigned DIAG_ISSUE = (MATRIX_N + MAT_LANES - 1) / MAT_LANES;
  localparam int unsigned TRACE_LEVELS = $clog2(MATRIX_N);
  localparam int unsigned QUOT_W = SCALE_W + 1;
  localparam int unsigned ENTRIES = MATRIX_N * (MATRIX_N + 1) / 2;
  localparam int unsigned BEATS = (ENTRIES + MAT_LANES - 1) / MAT_LANES;
  localparam int unsigned ZSUM_ENTRIES = (CTX_ZSUM_W + MANT_W - 1) / MANT_W;
  localparam int unsigned GROUPS =
      (ENTRIES + ZSUM_ENTRIES + CTX_GROUP_ENTRIES - 1) / CTX_GROUP_ENTRIES;

  // Tag word layout
  localparam int unsigned TAG_SLICE_W = CTX_SET_W;
  localparam int unsigned TAG_RAMS = 2;
  localparam int unsigned TAG_HALF_W = 128;
  localparam int unsigned ADDR_LSB = 64;

  logic                        ctx_rvt_ready;
  logic                        ctx_jac_valid;
  sdw_jac_in_t                 ctx_jac_beat;
  logic                        ctx_sched_evt_valid;
  sdw_ctx_evt_t                ctx_sched_evt;

  sdw_job_desc_t [ N_JOBS-1:0] sched_all_desc;
  sdw_bank_tab_t [N_BANKS-1:0] cfg_all_tab;

  logic                        context_use;
  logic                        back_issuing;
  logic                        merge_done;

  // Build the job table from a few free fields per slot
  // Every address folds to set 0. Timestamps are 0, so a way is stale only by its epoch, and a
  // minimum count of 0 leaves the solve decision to force_acc alone.
  always_comb begin
    sched_all_desc = '0;
    for (int slot = 0; slot < N_JOBS; slot++) begin
      sched_all_desc[slot].hdr.dev_addr[TAG_ID_W-1:0] = job_tag[slot];
      sched_all_desc[slot].hdr.dev_addr[TAG_SLICE_W+:TAG_ID_W] = job_tag[slot];
      sched_all_desc[slot].epoch[EPOCH_W-1] = job_epoch_old[slot];
      sched_all_desc[slot].epoch[0] = job_epoch_odd[slot];
      sched_all_desc[slot].param.force_acc = job_force_acc[slot];
    end
  end

  assign cfg_all_tab = '0;

  sdw_ctx #(
      .TICK_CYCLES(TICK_CYCLES),
      .SWEEP_LOG2 (SWEEP_LOG2),
      .MATRIX_N   (MATRIX_N)
  ) u_ctx (
      .clk                (clk),
      .rst_n              (rst_n),
      .sched_all_abort    (sched_all_abort),
      .rvt_ctx_valid      (rvt_ctx_valid),
      .ctx_rvt_ready      (ctx_rvt_ready),
      .rvt_ctx_beat       (rvt_ctx_beat),
      .sched_all_desc     (sched_all_desc),
      .cfg_all_tab        (cfg_all_tab),
      .cfg_ctx_epoch_wrap (cfg_ctx_epoch_wrap),
      .cfg_ctx_epoch_zero (cfg_ctx_epoch_zero),
      .ctx_jac_valid      (ctx_jac_valid),
      .jac_ctx_ready      (jac_ctx_ready),
      .ctx_jac_beat       (ctx_jac_beat),
      .ctx_sched_evt_valid(ctx_sched_evt_valid),
      .ctx_sched_evt      (ctx_sched_evt)
  );

  // Start in reset and stay out of it
  logic started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;
  always_comb begin
    assume (rst_n == started_q);
  end

`ifdef COVER_GUIDE
  // Leave out aborts and keep jac ready, so that the cover search stays short
  always_comb begin
    assume (!sched_all_abort && jac_ctx_ready);
  end
`endif

  // Hold the watched tag for the whole run, so that the proof covers every tag
  logic [TAG_ID_W-1:0] watch_tag_q;
  always_ff @(posedge clk) watch_tag_q <= watch_tag;
  always_comb begin
    if (started_q) assume (watch_tag == watch_tag_q);
  end

  // Mark the cycles in which a merge takes the old context, and the end of a merge
  assign context_use = (u_ctx.u_merge.state_q == M_PREP && u_ctx.u_merge.step_q == '0) ||
      u_ctx.u_merge.lane_issue || u_ctx.u_merge.zlane_issue;
  assign back_issuing = u_ctx.u_merge.state_q == M_PREP || u_ctx.u_merge.state_q == M_DIAG ||
      (u_ctx.u_merge.state_q == M_ENTRY && u_ctx.u_merge.step_q < 5'(BEATS));
  assign merge_done = (u_ctx.u_merge.state_q == M_ENTRY) &&
      (u_ctx.u_merge.step_q == 5'(BEATS - 1 + RESULT_LAT)) && !sched_all_abort;

  sdw_ctx_prop #(
      .TAG_ID_W(TAG_ID_W),
      .GROUPS  (GROUPS),
      .BEATS   (BEATS),
      .ENTRIES (ENTRIES)
  ) u_prop (
      .clk            (clk),
      .rst_n          (rst_n),
      .sched_all_abort(sched_all_abort),
      .watch_tag      (watch_tag),
      .lookup_commit  (u_ctx.lookup_commit),
      .lookup_hit     (u_ctx.u_lookup.hit),
      .lookup_restart (u_ctx.lookup_restart),
      .lookup_waiting (u_ctx.u_lookup.waiting),
      .lookup_victim  (u_ctx.u_lookup.chosen_index),
      .lookup_index   (u_ctx.lookup_index),
      .lookup_tag     (u_ctx.u_lookup.addr_q[TAG_ID_W-1:0]),
      .front_pinned   (u_ctx.front_pinned),
      .front_reading  (u_ctx.front_state_q == F_READ),
      .front_waiting  (u_ctx.front_state_q == F_WAIT),
      .front_held     (u_ctx.front_state_q == F_HELD),
      .front_restart  (u_ctx.front_restart_q),
      .front_index    (u_ctx.front_index_q),
      .read_issue     (u_ctx.read_issue),
      .merge_start    (u_ctx.merge_start),
      .back_busy      (u_ctx.back_busy),
      .back_started   (u_ctx.u_merge.started),
      .back_index     (u_ctx.back_index),
      .back_merge     (u_ctx.u_merge.merge_q),
      .back_forward   (u_ctx.u_merge.forward_q),
      .back_issuing   (back_issuing),
      .back_merging   (u_ctx.u_merge.state_q inside {M_PREP, M_DIAG, M_ENTRY}),
      .back_finishing (u_ctx.u_merge.state_q inside {M_TRACE, M_DIVIDE, M_WRITE}),
      .back_writing   (u_ctx.u_merge.state_q == M_WRITE),
      .back_step      (u_ctx.u_merge.step_q),
      .wbuf_valid     (u_ctx.u_merge.wbuf_valid_q),
      .wrap_now       (u_ctx.u_lookup.wrap_now),
      .context_use    (context_use),
      .merge_done     (merge_done),
      .written        (u_ctx.written),
      .ram_write      (u_ctx.u_merge.ram_we),
      .ram_addr       (u_ctx.u_merge.ram_addr),
      .valid          (u_ctx.u_lookup.valid_q)
  );

  // Tie the tag RAM words of set 0 to the ghost tags and to the lookup in progress
  logic [TAG_RAMS-1:0][2*TAG_HALF_W-1:0] tag_word_stored;
  logic [CTX_WAYS-1:0][DEV_ADDR_W-1:0] stored_addr;
  logic [CTX_WAYS-1:0][DEV_ADDR_W-1:0] read_addr;
  logic [CTX_WAYS-1:0] addr_form;
  logic lookup_late;

  for (genvar ram = 0; ram < TAG_RAMS; ram++) begin : g_tag_word
    assign tag_word_stored[ram] = u_ctx.u_lookup.g_tag_ram[ram].u_tag_ram.mem_q[0];
  end

  for (genvar way = 0; way < CTX_WAYS; way++) begin : g_way_addr
    assign stored_addr[way] = tag_word_stored[way/2][(way%2)*TAG_HALF_W+ADDR_LSB+:DEV_ADDR_W];
    assign read_addr[way] = u_ctx.u_lookup.tag_rdata[way/2][(way%2)*TAG_HALF_W+ADDR_LSB+:DEV_ADDR_W];
    assign addr_form[way] = stored_addr[way][DEV_ADDR_W-1:TAG_SLICE_W+TAG_ID_W] == '0 &&
        stored_addr[way][TAG_SLICE_W-1:TAG_ID_W] == '0 &&
        stored_addr[way][TAG_SLICE_W+:TAG_ID_W] == stored_addr[way][TAG_ID_W-1:0];

    a_stored_addr_form :
    assert property (@(posedge clk) !rst_n || !u_ctx.u_lookup.valid_q[way] || addr_form[way]);

    a_stored_tag :
    assert property (@(posedge clk) !rst_n || !u_ctx.u_lookup.valid_q[way] ||
        stored_addr[way][TAG_ID_W-1:0] == u_prop.way_tag_q[way]);

    a_match_read :
    assert property (@(posedge clk) !rst_n ||
        !(u_ctx.u_lookup.state_q inside {L_STALE, L_COMMIT}) ||
        u_ctx.u_lookup.match_q[way] == (read_addr[way] == u_ctx.u_lookup.addr_q));
  end

  assign lookup_late = u_ctx.u_lookup.state_q inside {L_COMPARE, L_STALE, L_COMMIT};

  a_read_word_held :
  assert property (@(posedge clk) !rst_n || !lookup_late ||
      u_ctx.u_lookup.tag_rdata == tag_word_stored);

  a_lookup_addr_form :
  assert property (@(posedge clk) !rst_n || u_ctx.u_lookup.state_q == L_IDLE ||
      (u_ctx.u_lookup.addr_q[DEV_ADDR_W-1:TAG_SLICE_W+TAG_ID_W] == '0 &&
       u_ctx.u_lookup.addr_q[TAG_SLICE_W-1:TAG_ID_W] == '0 &&
       u_ctx.u_lookup.addr_q[TAG_SLICE_W+:TAG_ID_W] == u_ctx.u_lookup.addr_q[TAG_ID_W-1:0]));

  // Keep the sequencers in their legal states and step ranges
  a_front_state_legal :
  assert property (@(posedge clk) !rst_n || u_ctx.front_state_q <= F_HELD);

  a_lookup_state_legal :
  assert property (@(posedge clk) !rst_n || u_ctx.u_lookup.state_q <= L_COMMIT);

  a_lookup_with_front :
  assert property (@(posedge clk) !rst_n ||
      (u_ctx.front_state_q == F_LOOKUP) == (u_ctx.u_lookup.state_q != L_IDLE));

  a_merge_steps :
  assert property (@(posedge clk) !rst_n || (u_ctx.u_merge.state_q <= M_WRITE &&
      (u_ctx.u_merge.state_q != M_IDLE || u_ctx.u_merge.step_q == '0) &&
      (u_ctx.u_merge.state_q != M_PREP || u_ctx.u_merge.step_q <= 5'd1) &&
      (u_ctx.u_merge.state_q != M_DIAG || u_ctx.u_merge.step_q <= 5'(DIAG_ISSUE + SUM_LAT)) &&
      (u_ctx.u_merge.state_q != M_ENTRY || u_ctx.u_merge.step_q <= 5'(BEATS - 1 + RESULT_LAT)) &&
      (u_ctx.u_merge.state_q != M_TRACE || u_ctx.u_merge.step_q <= 5'(TRACE_LEVELS)) &&
      (u_ctx.u_merge.state_q != M_DIVIDE || u_ctx.u_merge.step_q <= 5'(QUOT_W + 1)) &&
      (u_ctx.u_merge.state_q != M_WRITE || u_ctx.u_merge.step_q <= 5'(BEATS - 1))));

  a_held_in_merge :
  assert property (@(posedge clk) !rst_n || u_ctx.front_state_q != F_HELD ||
      (u_ctx.u_merge.state_q inside {M_PREP, M_DIAG} ||
       (u_ctx.u_merge.state_q == M_ENTRY && u_ctx.u_merge.step_q < 5'(BEATS))));

  // Evict no context pinned by a job whose merge has not started
  a_front_not_evicted :
  assert property (@(posedge clk) !rst_n || !(u_ctx.u_lookup.commit && !u_ctx.u_lookup.hit &&
      u_ctx.u_lookup.set_valid[u_ctx.u_lookup.chosen] && u_ctx.u_lookup.pin_front_valid &&
      u_ctx.u_lookup.pin_front_index == u_ctx.u_lookup.chosen_index));

endmodule
