// Context store checker

module sdw_ctx_chk
  import sdw_pkg::*;
#(
    parameter  int unsigned MATRIX_N = N_ELEM,
    localparam int unsigned BEATS    = (MATRIX_N * (MATRIX_N + 1) / 2 + MAT_LANES - 1) / MAT_LANES,
    localparam int unsigned BEAT_W   = (BEATS > 1) ? $clog2(BEATS) : 1
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            sched_all_abort,
    input logic                            rvt_ctx_valid,
    input logic                            ctx_rvt_ready,
    input sdw_mat_beat_t                   rvt_ctx_beat,
    input logic                            ctx_jac_valid,
    input logic                            jac_ctx_ready,
    input sdw_jac_in_t                     ctx_jac_beat,
    input logic                            ctx_sched_evt_valid,
    input sdw_ctx_evt_t                    ctx_sched_evt,
    input logic          [     BEAT_W-1:0] in_count,
    input logic                            lookup_commit,
    input logic                            lookup_hit,
    input logic                            lookup_waiting,
    input logic          [CTX_INDEX_W-1:0] lookup_victim,
    input logic          [CTX_INDEX_W-1:0] lookup_index,
    input logic                            written,
    input logic                            read_issue,
    input logic                            ram_write,
    input logic                            merge_start,
    input logic                            merge_merge,
    input logic                            merge_forward,
    input logic                            front_pinned,
    input logic          [CTX_INDEX_W-1:0] front_index,
    input logic                            back_busy,
    input logic                            back_started,
    input logic          [CTX_INDEX_W-1:0] back_index,
    input logic                            front_valid_bit,
    input logic                            back_valid_bit,
    input logic                            wrap_clear,
    input logic                            any_valid,
    input logic                            wrap_pulse,
    input logic                            epoch_zero,
    input logic          [    EPOCH_W-1:0] lookup_epoch,
    input logic                            one_valid,
    input logic                            wrap_pending
);

  localparam int unsigned FINISH_MAX = BEATS;

  logic in_fire;
  logic read_stale_q;
  logic [N_JOBS-1:0] looked_up_q;
  logic [$clog2(FINISH_MAX + 2)-1:0] finish_count_q;
  logic finishing_q;
  logic [SCALE_W-1:0] job_spread_q;

  assign in_fire = rvt_ctx_valid && ctx_rvt_ready;

  // Check both streams
  sdw_stream_chk #(
      .W($bits(sdw_mat_beat_t))
  ) u_in_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .abort  (sched_all_abort),
      .valid  (rvt_ctx_valid),
      .ready  (ctx_rvt_ready),
      .payload(rvt_ctx_beat)
  );

  sdw_stream_chk #(
      .W($bits(sdw_jac_in_t))
  ) u_out_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .abort  (sched_all_abort),
      .valid  (ctx_jac_valid),
      .ready  (jac_ctx_ready),
      .payload(ctx_jac_beat)
  );

  // Start checking reset only after one edge in reset, because simulation
  // begins with random flops and a reset that may already be low
  logic in_reset_q = 1'b0;

  always @(posedge clk) in_reset_q <= !rst_n;

  // Accept nothing in reset
  a_no_accept_in_reset :
  assert property (@(posedge clk) !rst_n && in_reset_q |-> !ctx_rvt_ready)
  else $error("input ready while in reset");

  // Take the beats of a matrix in order
  a_beat_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_fire |-> (rvt_ctx_beat.beat == MAT_BEAT_W'(in_count)) &&
                  (rvt_ctx_beat.last == (in_count == BEAT_W'(BEATS - 1))))
  else $error("input beat out of order");

  // Emit known events, one a cycle, a written event only after its lookup
  a_event_known :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_sched_evt_valid |-> !$isunknown(
      ctx_sched_evt
  ))
  else $error("event is X");

  a_one_event :
  assert property (@(posedge clk) disable iff (!rst_n) !(lookup_commit && written))
  else $error("lookup and written event in one cycle");

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      looked_up_q <= '0;
    end else if (ctx_sched_evt_valid) begin
      looked_up_q[ctx_sched_evt.slot] <= (ctx_sched_evt.kind == CTX_EVT_LOOKUP);
    end
  end

  a_written_after_lookup :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_sched_evt_valid && (ctx_sched_evt.kind == CTX_EVT_WRITTEN) |->
          looked_up_q[ctx_sched_evt.slot])
  else $error("written event without its lookup");

  // Never evict a pinned context
  a_pinned_not_victim :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_commit && back_busy && (lookup_index == back_index) |-> lookup_hit)
  else $error("lookup committed on a way pinned by the job in write-back");

  a_front_not_victim :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_commit && front_pinned && (lookup_index == front_index) |-> lookup_hit)
  else $error("lookup committed on a way pinned by the front job");

  // Wait only on a live pin, and stop waiting once its write-back ends
  a_wait_on_pin :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_waiting |-> back_busy && (lookup_victim == back_index))
  else $error("lookup waits on a way that no job has pinned");

  a_wait_ends :
  assert property (@(posedge clk) disable iff (!rst_n) written |=> !lookup_waiting)
  else $error("lookup still waits after the write-back of its victim");

  // Forward a read taken before the last write-back of its context
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_stale_q <= 1'b0;
    end else if (read_issue) begin
      read_stale_q <= back_busy && (back_index == front_index);
    end
  end

  a_same_tag_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_start && merge_merge && read_stale_q |=> merge_forward)
  else $error("merge used a context read before the last write-back of that context");

  // Keep the spread of a job on every beat
  always_ff @(posedge clk) begin
    if (ctx_jac_valid && jac_ctx_ready) begin
      job_spread_q <= ctx_jac_beat.spread;
    end
  end

  a_spread_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_jac_valid && jac_ctx_ready && (ctx_jac_beat.beat != '0) |->
          ctx_jac_beat.spread == job_spread_q)
  else $error("spread changed within a job");

  a_merge_after_writeback :
  assert property (@(posedge clk) disable iff (!rst_n) merge_start |-> !back_busy)
  else $error("merge started while the merge buffer was in use");

  a_read_port_free :
  assert property (@(posedge clk) disable iff (!rst_n) !(read_issue && ram_write))
  else $error("matrix read in a write-back cycle");

  // Clear jac and pinned contexts on abort, and finish a started write-back
  a_quiet_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n) sched_all_abort |=> !ctx_jac_valid)
  else $error("jac beat after abort");

  a_abort_drops_front :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_all_abort && front_pinned |=> !front_valid_bit)
  else $error("pinned context of an aborted job still valid");

  a_abort_drops_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_all_abort && back_busy && !back_started |=> !back_valid_bit)
  else $error("context of a merge dropped by abort still valid");

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      finishing_q    <= 1'b0;
      finish_count_q <= '0;
    end else if (sched_all_abort) begin
      finishing_q    <= back_started;
      finish_count_q <= '0;
    end else if (finishing_q) begin
      finishing_q    <= back_busy;
      finish_count_q <= finish_count_q + 1'b1;
    end
  end

  a_abort_finish_bound :
  assert property (@(posedge clk) disable iff (!rst_n) finishing_q |-> finish_count_q <= ($clog2(
      FINISH_MAX + 2
  ))'(FINISH_MAX))
  else $error("write-back started before abort did not finish in time");

  // Release every pin after an abort, at once or when a started write-back ends
  a_abort_unpins_front :
  assert property (@(posedge clk) disable iff (!rst_n) sched_all_abort |=> !front_pinned)
  else $error("front job still pinned after abort");

  a_abort_unpins_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_all_abort && !back_started |=> !back_busy)
  else $error("job whose write-back had not started still pinned after abort");

  // Clear every valid bit at a second wrap while the first is pending
  a_wrap_clears :
  assert property (@(posedge clk) disable iff (!rst_n) wrap_clear |=> !any_valid)
  else $error("valid context left after epoch wrap");

  // Order the wrap between the jobs granted before and after the flip
  logic wrap_seen_q;
  logic post_wrap_job;

  assign post_wrap_job = !(lookup_epoch == '1 && epoch_zero);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrap_seen_q <= 1'b0;
    end else if (wrap_pulse) begin
      wrap_seen_q <= 1'b1;
    end else if (lookup_commit && post_wrap_job) begin
      wrap_seen_q <= 1'b0;
    end
  end

  a_wrap_before_new_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_commit && wrap_seen_q && post_wrap_job |=> one_valid)
  else $error("job granted after an epoch wrap looked up a context of the old epoch");

  a_wrap_kept_pending :
  assert property (@(posedge clk) disable iff (!rst_n) wrap_seen_q |-> wrap_pending)
  else $error("epoch wrap dropped before a job granted after it looked up");

endmodule

bind sdw_ctx sdw_ctx_chk #(
    .MATRIX_N(MATRIX_N)
) u_sdw_ctx_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .sched_all_abort    (sched_all_abort),
    .rvt_ctx_valid      (rvt_ctx_valid),
    .ctx_rvt_ready      (ctx_rvt_ready),
    .rvt_ctx_beat       (rvt_ctx_beat),
    .ctx_jac_valid      (ctx_jac_valid),
    .jac_ctx_ready      (jac_ctx_ready),
    .ctx_jac_beat       (ctx_jac_beat),
    .ctx_sched_evt_valid(ctx_sched_evt_valid),
    .ctx_sched_evt      (ctx_sched_evt),
    .in_count           (in_count_q),
    .lookup_commit      (lookup_commit),
    .lookup_hit         (u_lookup.hit),
    .lookup_waiting     (u_lookup.waiting),
    .lookup_victim      (u_lookup.chosen_index),
    .lookup_index       (lookup_index),
    .written            (written),
    .read_issue         (read_issue),
    .ram_write          (|u_merge.ram_we),
    .merge_start        (merge_start),
    .merge_merge        (!front_restart_q),
    .merge_forward      (u_merge.forward_q),
    .front_pinned       (front_pinned),
    .front_index        (front_index_q),
    .back_busy          (back_busy),
    .back_started       (u_merge.started),
    .back_index         (back_index),
    .front_valid_bit    (u_lookup.valid_q[front_index_q]),
    .back_valid_bit     (u_lookup.valid_q[back_index]),
    .wrap_clear         (u_lookup.wrap_q && u_lookup.wrap_pending_q),
    .any_valid          (|u_lookup.valid_q),
    .wrap_pulse         (u_lookup.wrap_q),
    .epoch_zero         (cfg_ctx_epoch_zero),
    .lookup_epoch       (u_lookup.epoch_q),
    .one_valid          ($onehot(u_lookup.valid_q)),
    .wrap_pending       (u_lookup.wrap_pending_q)
);
