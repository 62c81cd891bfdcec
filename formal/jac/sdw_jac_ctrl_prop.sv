// Jacobi controller completion properties

module sdw_jac_ctrl_prop
  import sdw_pkg::*;
#(
    parameter int unsigned N = 4,
    parameter int unsigned LOAD_BEAT_W = 5,
    parameter int unsigned COL_W = 3,
    parameter int unsigned STEP_W = 5,
    parameter int unsigned PHASE_W = 5
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   sched_all_abort,
    input logic                   in_ctrl_valid,
    input logic                   ctrl_in_ready_q,
    input logic [    SWEEP_W-1:0] in_ctrl_sweeps,
    input logic                   ctrl_out_valid_q,
    input logic                   out_ctrl_ready,
    input logic [            2:0] state_q,
    input logic [LOAD_BEAT_W-1:0] in_count_q,
    input logic [    PHASE_W-1:0] phase_q,
    input logic [     STEP_W-1:0] step_q,
    input logic [     STEP_W-1:0] steps_q,
    input logic [        COL_W:0] out_count_q
);

  localparam int unsigned B_IN = (N * (N + 1) / 2 + MAT_LANES - 1) / MAT_LANES;
  localparam int unsigned STEP_CYCLES = 24;
  localparam int unsigned COUNT_W = 12;
  localparam logic [2:0] ST_LOAD = 3'd0;
  localparam logic [2:0] ST_FILL = 3'd1;
  localparam logic [2:0] ST_INIT = 3'd2;
  localparam logic [2:0] ST_RUN = 3'd3;
  localparam logic [2:0] ST_FINAL = 3'd4;
  localparam logic [2:0] ST_UNLOAD = 3'd5;

  logic                   in_fire;
  logic                   out_fire;
  logic                   in_last;
  logic                   out_last;
  logic                   stall;
  logic [LOAD_BEAT_W-1:0] seen_in_q;
  logic [        COL_W:0] seen_out_q;
  logic                   active_q;
  logic [    COUNT_W-1:0] job_cycles_q;
  logic [    COUNT_W-1:0] job_bound_q;
  logic [    SWEEP_W-1:0] sweeps;
  logic [    COUNT_W-1:0] run_cycles;

  assign in_fire = in_ctrl_valid && ctrl_in_ready_q;
  assign out_fire = ctrl_out_valid_q && out_ctrl_ready;
  assign in_last = in_fire && seen_in_q == LOAD_BEAT_W'(B_IN - 1);
  assign out_last = out_fire && seen_out_q == (COL_W + 1)'(N - 1);
  assign stall = ctrl_out_valid_q && !out_ctrl_ready;
  assign sweeps = (in_ctrl_sweeps < SWEEP_W'(SWEEP_MIN)) ? SWEEP_W'(SWEEP_MIN) :
      (in_ctrl_sweeps > SWEEP_W'(SWEEP_MAX)) ? SWEEP_W'(SWEEP_MAX) : in_ctrl_sweeps;
  assign run_cycles = COUNT_W'(STEP_CYCLES) * COUNT_W'(steps_q);

  // Count the busy cycles of a job as the bound checker does
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_in_q    <= '0;
      seen_out_q   <= '0;
      active_q     <= 1'b0;
      job_cycles_q <= '0;
      job_bound_q  <= '0;
    end else if (sched_all_abort) begin
      seen_in_q    <= '0;
      seen_out_q   <= '0;
      active_q     <= 1'b0;
      job_cycles_q <= '0;
    end else begin
      if (in_fire) seen_in_q <= in_last ? '0 : seen_in_q + 1'b1;
      if (out_fire) seen_out_q <= out_last ? '0 : seen_out_q + 1'b1;
      if (in_last) begin
        active_q     <= 1'b1;
        job_cycles_q <= '0;
        job_bound_q  <= COUNT_W'(STEP_CYCLES * (N - 1) * sweeps + N + 4);
      end else if (out_last) begin
        active_q <= 1'b0;
      end else if (active_q && !stall) begin
        job_cycles_q <= job_cycles_q + 1'b1;
      end
    end
  end

  // Finish every job within its cycle bound
  a_completion_bound :
  assert property (@(posedge clk) !rst_n || !active_q || job_cycles_q < job_bound_q);

  // Tie the count to the controller state so the bound is inductive
  a_active_state :
  assert property (@(posedge clk) !rst_n || active_q == (state_q != ST_LOAD));

  a_input_count :
  assert property (@(posedge clk) !rst_n || seen_in_q == in_count_q);

  a_ready_in_load :
  assert property (@(posedge clk) !rst_n || !ctrl_in_ready_q || state_q == ST_LOAD);

  a_bound_steps :
  assert property (@(posedge clk) !rst_n || !active_q ||
      (job_bound_q == run_cycles + COUNT_W'(N + 4) &&
       steps_q >= STEP_W'(SWEEP_MIN * (N - 1)) && steps_q <= STEP_W'(SWEEP_MAX * (N - 1))));

  a_fill_count :
  assert property (@(posedge clk) !rst_n || state_q != ST_FILL || job_cycles_q == '0);

  a_init_count :
  assert property (@(posedge clk) !rst_n || state_q != ST_INIT || job_cycles_q == COUNT_W'(1));

  a_run_count :
  assert property (@(posedge clk) !rst_n || state_q != ST_RUN ||
      (step_q >= STEP_W'(1) && step_q <= steps_q && phase_q <= PHASE_W'(STEP_CYCLES - 1) &&
       job_cycles_q == COUNT_W'(2) + COUNT_W'(STEP_CYCLES) * COUNT_W'(step_q - 1'b1) +
       COUNT_W'(phase_q)));

  a_final_count :
  assert property (@(posedge clk) !rst_n || state_q != ST_FINAL ||
      job_cycles_q == run_cycles + COUNT_W'(2));

  a_unload_count :
  assert property (@(posedge clk) !rst_n || state_q != ST_UNLOAD ||
      (out_count_q <= (COL_W + 1)'(N) &&
       job_cycles_q == run_cycles + COUNT_W'(3) + COUNT_W'(out_count_q)));

  a_last_beat_held :
  assert property (@(posedge clk) !rst_n || state_q != ST_UNLOAD ||
      out_count_q != (COL_W + 1)'(N) || ctrl_out_valid_q);

  a_output_count :
  assert property (@(posedge clk) !rst_n ||
      seen_out_q + (COL_W + 1)'(ctrl_out_valid_q) == out_count_q);

  a_no_count_outside_unload :
  assert property (@(posedge clk) !rst_n || state_q == ST_UNLOAD || out_count_q == '0);

  a_output_in_unload :
  assert property (@(posedge clk) !rst_n || !ctrl_out_valid_q || state_q == ST_UNLOAD);

  a_state_legal :
  assert property (@(posedge clk) !rst_n || state_q <= ST_UNLOAD);

  // Reach a completed job, an output stall the bound does not count, and an abort mid-run
  c_job_done :
  cover property (@(posedge clk) rst_n && active_q && out_last && !sched_all_abort);

  c_output_stall :
  cover property (@(posedge clk) rst_n && active_q && stall);

  c_abort_running :
  cover property (@(posedge clk) rst_n && active_q && state_q == ST_RUN && sched_all_abort);

endmodule
