// Jacobi array layout top

module sdw_jac8_top
  import sdw_pkg::*;
#(
    parameter int unsigned N = 8
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               in_valid,
    output logic                               in_ready,
    input  logic [MAT_LANES-1:0][  MANT_W-1:0] in_lanes,
    input  logic [  SWEEP_W-1:0]               in_sweeps,
    output logic                               out_valid,
    input  logic                               out_ready,
    output logic [   ELEM_W-1:0]               out_col,
    output logic [  SWEEP_W-1:0]               out_sweeps,
    output logic [ EIGVAL_W-1:0]               out_eigval,
    output logic [        N-1:0][EIGVEC_W-1:0] out_vec
);

  localparam int unsigned SHIFT_W = 6;

  typedef struct packed {
    logic [MAT_LANES-1:0][MANT_W-1:0] lanes;
    logic [SWEEP_W-1:0]               sweeps;
  } layout_in_t;

  typedef struct packed {
    logic [ELEM_W-1:0]          col;
    logic [SWEEP_W-1:0]         sweeps;
    logic [EIGVAL_W-1:0]        eigval;
    logic [N-1:0][EIGVEC_W-1:0] vec;
  } layout_out_t;

  layout_in_t                                 port_in;
  layout_in_t                                 skid_in;
  layout_out_t                                beat_q;
  layout_out_t                                port_out;
  logic                                       skid_in_valid;
  logic                                       ctrl_in_ready;
  logic        [ MAT_LANES-1:0][  MANT_W-1:0] lanes_q;

  logic                                       array_load;
  logic        [MAT_BEAT_W-1:0]               array_beat;
  logic                                       dpe_iter;
  logic        [   SHIFT_W-1:0]               dpe_shift;
  logic        [   SHIFT_W-1:0]               dpe_shift_m1;
  logic                                       ope_iter;
  logic        [   SHIFT_W-1:0]               ope_shift;
  logic                                       dpe_conv;
  logic                                       dpe_init;
  logic                                       all_xchg;
  logic                                       all_sh;
  logic                                       all_shv;
  logic                                       all_unload;
  logic                                       beat_valid;
  logic                                       beat_ready;
  logic        [    ELEM_W-1:0]               beat_col;
  logic        [   SWEEP_W-1:0]               job_sweeps;
  logic        [  EIGVAL_W-1:0]               array_eigval;
  logic        [         N-1:0][EIGVEC_W-1:0] array_vec;

  // Register the input port
  assign port_in.lanes  = in_lanes;
  assign port_in.sweeps = in_sweeps;

  sdw_skid #(
      .T(layout_in_t)
  ) u_in_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (1'b0),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (port_in),
      .out_valid(skid_in_valid),
      .out_ready(ctrl_in_ready),
      .out_data (skid_in)
  );

  // Hold each beat for the array write
  always_ff @(posedge clk) begin
    if (skid_in_valid && ctrl_in_ready) lanes_q <= skid_in.lanes;
  end

  sdw_jac_ctrl #(
      .N          (N),
      .SHIFT_W    (SHIFT_W),
      .LOAD_BEAT_W(MAT_BEAT_W),
      .COL_W      (ELEM_W)
  ) u_ctrl (
      .clk                (clk),
      .rst_n              (rst_n),
      .sched_all_abort    (1'b0),
      .in_ctrl_valid      (skid_in_valid),
      .ctrl_in_ready_q    (ctrl_in_ready),
      .in_ctrl_sweeps     (skid_in.sweeps),
      .ctrl_out_sweeps_q  (job_sweeps),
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
      .ctrl_out_valid_q   (beat_valid),
      .out_ctrl_ready     (beat_ready),
      .ctrl_out_col       (beat_col)
  );

  sdw_jac_array #(
      .N          (N),
      .SHIFT_W    (SHIFT_W),
      .LOAD_BEAT_W(MAT_BEAT_W)
  ) u_array (
      .clk              (clk),
      .ctrl_dpe_iter    (dpe_iter),
      .ctrl_dpe_shift   (dpe_shift),
      .ctrl_dpe_shift_m1(dpe_shift_m1),
      .ctrl_ope_iter    (ope_iter),
      .ctrl_ope_shift   (ope_shift),
      .ctrl_dpe_conv    (dpe_conv),
      .ctrl_dpe_init    (dpe_init),
      .ctrl_all_xchg    (all_xchg),
      .ctrl_all_sh      (all_sh),
      .ctrl_all_shv     (all_shv),
      .ctrl_all_unload  (all_unload),
      .load_all_en      (array_load),
      .load_all_beat    (array_beat),
      .load_all_lanes   (lanes_q),
      .array_out_eigval (array_eigval),
      .array_out_vec    (array_vec)
  );

  // Register each eigenpair
  always_ff @(posedge clk) begin
    if (all_unload) begin
      beat_q.col    <= beat_col;
      beat_q.sweeps <= job_sweeps;
      beat_q.eigval <= array_eigval;
      beat_q.vec    <= array_vec;
    end
  end

  // Register the output port
  sdw_skid #(
      .T(layout_out_t)
  ) u_out_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (1'b0),
      .in_valid (beat_valid),
      .in_ready (beat_ready),
      .in_data  (beat_q),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (port_out)
  );

  assign out_col    = port_out.col;
  assign out_sweeps = port_out.sweeps;
  assign out_eigval = port_out.eigval;
  assign out_vec    = port_out.vec;

endmodule
