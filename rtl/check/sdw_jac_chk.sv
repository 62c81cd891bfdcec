// Jacobi unit checker

module sdw_jac_chk
  import sdw_pkg::*;
#(
    parameter int unsigned N = JAC_N
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        sched_all_abort,
    input logic                        ctx_jac_valid,
    input logic                        jac_ctx_ready,
    input sdw_jac_in_t                 ctx_jac_beat,
    input sdw_job_desc_t [ N_JOBS-1:0] sched_all_desc,
    input sdw_bank_tab_t [N_BANKS-1:0] cfg_all_tab,
    input logic                        jac_order_valid,
    input logic                        order_jac_ready,
    input sdw_eig_beat_t               jac_order_beat
);

  localparam int unsigned B_IN = (N * (N + 1) / 2 + MAT_LANES - 1) / MAT_LANES;
  localparam int unsigned STEP_CYCLES = 24;
  localparam int unsigned CYCLE_W = 16;
  localparam int unsigned COL_COUNT_W = ELEM_W + 1;

  logic in_fire;
  logic out_fire;
  logic in_last;
  logic out_last;
  logic stall;
  logic [MAT_BEAT_W-1:0] in_count_q;
  logic [COL_COUNT_W-1:0] out_count_q;
  logic active_q;
  logic [CYCLE_W-1:0] job_cycles_q;
  logic [CYCLE_W-1:0] job_bound_q;
  logic [SWEEP_W-1:0] sweeps_raw;
  logic [SWEEP_W-1:0] sweeps;

  assign in_fire = ctx_jac_valid && jac_ctx_ready;
  assign out_fire = jac_order_valid && order_jac_ready;
  assign in_last = in_fire && in_count_q == MAT_BEAT_W'(B_IN - 1);
  assign out_last = out_fire && out_count_q == COL_COUNT_W'(N - 1);
  assign stall = jac_order_valid && !order_jac_ready;
  assign sweeps_raw = cfg_all_tab[sched_all_desc[ctx_jac_beat.tag.slot].bank].sweeps;
  assign sweeps = (sweeps_raw < SWEEP_W'(SWEEP_MIN)) ? SWEEP_W'(SWEEP_MIN) :
      (sweeps_raw > SWEEP_W'(SWEEP_MAX)) ? SWEEP_W'(SWEEP_MAX) : sweeps_raw;

  // Check both streams
  sdw_stream_chk #(
      .W($bits(sdw_jac_in_t))
  ) u_in_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .abort  (sched_all_abort),
      .valid  (ctx_jac_valid),
      .ready  (jac_ctx_ready),
      .payload(ctx_jac_beat)
  );

  sdw_stream_chk #(
      .W($bits(sdw_eig_beat_t))
  ) u_out_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .abort  (sched_all_abort),
      .valid  (jac_order_valid),
      .ready  (order_jac_ready),
      .payload(jac_order_beat)
  );

  // Track beats and the job's busy cycles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_count_q   <= '0;
      out_count_q  <= '0;
      active_q     <= 1'b0;
      job_cycles_q <= '0;
      job_bound_q  <= '0;
    end else if (sched_all_abort) begin
      in_count_q   <= '0;
      out_count_q  <= '0;
      active_q     <= 1'b0;
      job_cycles_q <= '0;
    end else begin
      if (in_fire) in_count_q <= in_last ? '0 : in_count_q + 1'b1;
      if (out_fire) out_count_q <= out_last ? '0 : out_count_q + 1'b1;
      if (in_last) begin
        active_q     <= 1'b1;
        job_cycles_q <= '0;
        job_bound_q  <= CYCLE_W'(STEP_CYCLES * (N - 1) * sweeps + N + 4);
      end else if (out_last) begin
        active_q <= 1'b0;
      end else if (active_q && !stall) begin
        job_cycles_q <= job_cycles_q + 1'b1;
      end
    end
  end

  // Check beat numbering
  a_in_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_fire |-> ctx_jac_beat.beat == in_count_q &&
      ctx_jac_beat.last == (in_count_q == MAT_BEAT_W'(B_IN - 1)))
  else $error("jac input beat %0d out of order", ctx_jac_beat.beat);

  a_out_col :
  assert property (@(posedge clk) disable iff (!rst_n)
      jac_order_valid |-> jac_order_beat.col == ELEM_W'(out_count_q) &&
      jac_order_beat.last == (out_count_q == COL_COUNT_W'(N - 1)))
  else $error("jac output column %0d out of order", jac_order_beat.col);

  // Keep one job at a time
  a_no_input_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) active_q |-> !jac_ctx_ready)
  else $error("jac takes input while a job runs");

  a_output_only_when_busy :
  assert property (@(posedge clk) disable iff (!rst_n) jac_order_valid |-> active_q)
  else $error("jac output without a job");

  // Start checking reset only after one edge in reset, because simulation
  // begins with random flops and a reset that may already be low
  logic in_reset_q = 1'b0;

  always @(posedge clk) in_reset_q <= !rst_n;

  // Hold both handshakes off in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && in_reset_q |-> !jac_ctx_ready && !jac_order_valid)
  else $error("jac handshake active in reset");

  // Finish every job within its cycle bound
  a_completion_bound :
  assert property (@(posedge clk) disable iff (!rst_n) active_q |-> job_cycles_q < job_bound_q)
  else $error("jac job exceeds %0d cycles", job_bound_q);

  a_first_beat_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) active_q && $rose(
      jac_order_valid
  ) && out_count_q == '0 |-> job_cycles_q == job_bound_q - CYCLE_W'(N))
  else $error("jac first output beat after %0d cycles", job_cycles_q);

endmodule

bind sdw_jac sdw_jac_chk #(
    .N(N)
) u_sdw_jac_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .sched_all_abort(sched_all_abort),
    .ctx_jac_valid  (ctx_jac_valid),
    .jac_ctx_ready  (jac_ctx_ready),
    .ctx_jac_beat   (ctx_jac_beat),
    .sched_all_desc (sched_all_desc),
    .cfg_all_tab    (cfg_all_tab),
    .jac_order_valid(jac_order_valid),
    .order_jac_ready(order_jac_ready),
    .jac_order_beat (jac_order_beat)
);
