// Jacobi eigensolver

module sdw_jac
  import sdw_pkg::*;
#(
    parameter int unsigned N = JAC_N
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        sched_all_abort,
    input  logic                        ctx_jac_valid,
    output logic                        jac_ctx_ready,
    input  sdw_jac_in_t                 ctx_jac_beat,
    input  sdw_job_desc_t [ N_JOBS-1:0] sched_all_desc,
    input  sdw_bank_tab_t [N_BANKS-1:0] cfg_all_tab,
    output logic                        jac_order_valid,
    input  logic                        order_jac_ready,
    output sdw_eig_beat_t               jac_order_beat
);

  localparam int unsigned SHIFT_W = 6;

  logic                                        in_fire;
  logic                                        in_ready;
  logic         [   SWEEP_W-1:0]               job_sweeps;
  logic         [   SWEEP_W-1:0]               out_sweeps;
  logic         [ MAT_LANES-1:0][  MANT_W-1:0] lanes_q;
  sdw_job_tag_t                                tag_q;
  logic         [   COUNT_W-1:0]               count_q;
  logic         [   SCALE_W-1:0]               scale_q;
  logic         [   SCALE_W-1:0]               spread_q;
  logic                                        smooth_q;

  logic                                        array_load;
  logic         [MAT_BEAT_W-1:0]               array_beat;
  logic                                        dpe_iter;
  logic         [   SHIFT_W-1:0]               dpe_shift;
  logic         [   SHIFT_W-1:0]               dpe_shift_m1;
  logic                                        ope_iter;
  logic         [   SHIFT_W-1:0]               ope_shift;
  logic                                        dpe_conv;
  logic                                        dpe_init;
  logic                                        all_xchg;
  logic                                        all_sh;
  logic                                        all_shv;
  logic                                        all_unload;
  logic                                        out_valid;
  logic         [    ELEM_W-1:0]               out_col;
  logic signed  [  EIGVAL_W-1:0]               array_eigval;
  logic         [         N-1:0][EIGVEC_W-1:0] array_vec;

  assign in_fire = ctx_jac_valid && in_ready;
  assign jac_ctx_ready = in_ready;
  assign job_sweeps = cfg_all_tab[sched_all_desc[ctx_jac_beat.tag.slot].bank].sweeps;

  // Register each input beat
  always_ff @(posedge clk) begin
    if (in_fire) begin
      lanes_q <= ctx_jac_beat.val;
      tag_q <= ctx_jac_beat.tag;
      count_q <= ctx_jac_beat.count;
      scale_q <= ctx_jac_beat.scale;
      spread_q <= ctx_jac_beat.spread;
      smooth_q <= cfg_all_tab[sched_all_desc[ctx_jac_beat.tag.slot].bank].smooth;
    end
  end

  sdw_jac_ctrl #(
      .N          (N),
      .SHIFT_W    (SHIFT_W),
      .LOAD_BEAT_W(MAT_BEAT_W),
      .COL_W      (ELEM_W)
  ) u_ctrl (
      .clk                (clk),
      .rst_n              (rst_n),
      .sched_all_abort    (sched_all_abort),
      .in_ctrl_valid      (ctx_jac_valid),
      .ctrl_in_ready_q    (in_ready),
      .in_ctrl_sweeps     (job_sweeps),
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
      .out_ctrl_ready     (order_jac_ready),
      .ctrl_out_col       (out_col)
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

  // Register the output eigenpair
  sdw_eig_beat_t out_beat_q;
  always_ff @(posedge clk) begin
    if (all_unload) begin
      out_beat_q.tag    <= tag_q;
      out_beat_q.col    <= out_col;
      out_beat_q.last   <= out_col == ELEM_W'(N - 1);
      out_beat_q.sweeps <= out_sweeps;
      out_beat_q.count  <= count_q;
      out_beat_q.smooth <= smooth_q;
      out_beat_q.scale  <= scale_q;
      out_beat_q.spread <= spread_q;
      out_beat_q.eigval <= array_eigval;
      out_beat_q.vec    <= '0;
      for (int e = 0; e < int'(N); e++) begin
        out_beat_q.vec[e] <= array_vec[e];
      end
    end
  end

  assign jac_order_valid = out_valid;
  assign jac_order_beat  = out_beat_q;

endmodule
