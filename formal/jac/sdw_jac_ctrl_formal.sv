// Jacobi controller proof top

module sdw_jac_ctrl_formal
  import sdw_pkg::*;
#(
    parameter int unsigned N = 4
) (
    input logic               clk,
    input logic               rst_n,
    input logic               sched_all_abort,
    input logic               in_valid,
    input logic [SWEEP_W-1:0] in_sweeps,
    input logic               out_ready
);

  localparam int unsigned SHIFT_W = 6;
  localparam int unsigned COL_W = 3;

  logic                  in_ready;
  logic                  out_valid;
  logic [     COL_W-1:0] out_col;
  logic [   SWEEP_W-1:0] out_sweeps;
  logic                  array_load;
  logic [MAT_BEAT_W-1:0] array_beat;
  logic                  dpe_iter;
  logic [   SHIFT_W-1:0] dpe_shift;
  logic [   SHIFT_W-1:0] dpe_shift_m1;
  logic                  ope_iter;
  logic [   SHIFT_W-1:0] ope_shift;
  logic                  dpe_conv;
  logic                  dpe_init;
  logic                  all_xchg;
  logic                  all_sh;
  logic                  all_shv;
  logic                  all_unload;

  sdw_jac_ctrl #(
      .N          (N),
      .SHIFT_W    (SHIFT_W),
      .LOAD_BEAT_W(MAT_BEAT_W),
      .COL_W      (COL_W)
  ) u_ctrl (
      .clk                (clk),
      .rst_n              (rst_n),
      .sched_all_abort    (sched_all_abort),
      .in_ctrl_valid      (in_valid),
      .ctrl_in_ready_q    (in_ready),
      .in_ctrl_sweeps     (in_sweeps),
      .ctrl_out_sweeps_q  (out_sweeps),
      .ctrl_array_load_q  (array_load),
      .ctrl_array_beat_q  (array_beat),
      .ctrl_dpe_iter_q    (dpe_iter),
      .ctrl_dpe_shift_q   (dpe_shift),
      .ctrl_dpe_shift_m1_q(dpe_shift_m1),
      .ctrl_ope_iter_q    (ope_iter),
      .ctrl_ope_shift_q   (ope_shift),
      .ctrl_dpe_conv_q    (dpe_conv),
      .ctrl_dpe_init_q    (dpe_init),
      .ctrl_all_xchg_q    (all_xchg),
      .ctrl_all_sh_q      (all_sh),
      .ctrl_all_shv_q     (all_shv),
      .ctrl_all_unload    (all_unload),
      .ctrl_out_valid_q   (out_valid),
      .out_ctrl_ready     (out_ready),
      .ctrl_out_col       (out_col)
  );

  // Start in reset
  logic started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;
  always_comb begin
    if (!started_q) assume (!rst_n);
  end

`ifdef COVER_SHORTEST
  // Offer every job at once with the fewest sweeps and no abort, and hold the output ready high
  // or low, so that the search for a finished or stalled job follows one schedule
  always_comb begin
    assume (in_valid && in_sweeps == SWEEP_W'(SWEEP_MIN) && !sched_all_abort);
`ifdef COVER_STALL
    assume (!out_ready);
`else
    assume (out_ready);
`endif
  end
`endif

endmodule

bind sdw_jac_ctrl sdw_jac_ctrl_prop #(
    .N          (N),
    .LOAD_BEAT_W(LOAD_BEAT_W),
    .COL_W      (COL_W),
    .STEP_W     (STEP_W),
    .PHASE_W    (STEP_PHASE_W)
) u_prop (
    .clk             (clk),
    .rst_n           (rst_n),
    .sched_all_abort (sched_all_abort),
    .in_ctrl_valid   (in_ctrl_valid),
    .ctrl_in_ready_q (ctrl_in_ready_q),
    .in_ctrl_sweeps  (in_ctrl_sweeps),
    .ctrl_out_valid_q(ctrl_out_valid_q),
    .out_ctrl_ready  (out_ctrl_ready),
    .state_q         (state_q),
    .in_count_q      (in_count_q),
    .phase_q         (phase_q),
    .step_q          (step_q),
    .steps_q         (steps_q),
    .out_count_q     (out_count_q)
);
