// Jacobi vector element

module sdw_jac_vpe #(
    parameter int unsigned W = 25,
    parameter int unsigned FRAC = 22,
    parameter int unsigned SHIFT_W = 6,
    parameter bit DIAG = 1'b0
) (
    input  logic                      clk,
    input  logic                      ctrl_ope_iter,
    input  logic [SHIFT_W-1:0]        ctrl_ope_shift,
    input  logic                      ctrl_all_xchg,
    input  logic                      ctrl_all_shv,
    input  logic                      ctrl_dpe_init,
    input  logic                      ctrl_all_unload,
    input  logic                      col_vpe_sign_neg,
    input  logic [        3:0][W-1:0] xchg_vpe_val,
    input  logic [        1:0][W-1:0] next_vpe_val,
    output logic [        3:0][W-1:0] vpe_all_val_q
);

  localparam int unsigned A = 0;
  localparam int unsigned B = 1;
  localparam int unsigned C = 2;
  localparam int unsigned D = 3;
  localparam logic [W-1:0] ONE = W'(1) << FRAC;
  localparam logic [W-1:0] DIAG_INIT = DIAG ? ONE : '0;

  // Round and shift one operand, negated on request
  function automatic logic [W:0] rnd_term(input logic [W-1:0] z, input logic [SHIFT_W-1:0] k,
                                          input logic neg);
    logic signed [W:0] wide;
    wide = $signed({z, 1'b0}) >>> k;
    return {wide[W:1] ^ {W{neg}}, wide[0] ^ neg};
  endfunction

  // Round half to even by one bit
  function automatic logic [W-1:0] rne_half(input logic [W-1:0] z);
    logic [W-1:0] q;
    logic round_up;
    q = {z[W-1], z[W-1:1]};
    round_up = z[0] & q[0];
    return q + W'(round_up);
  endfunction

  // Rotate both rows by the column sign
  logic cn;
  logic [3:0][W:0] t_col;
  logic [3:0][W-1:0] iter_next;
  assign cn = col_vpe_sign_neg;
  always_comb begin
    t_col[A] = rnd_term(vpe_all_val_q[B], ctrl_ope_shift, ~cn);
    t_col[B] = rnd_term(vpe_all_val_q[A], ctrl_ope_shift, cn);
    t_col[C] = rnd_term(vpe_all_val_q[D], ctrl_ope_shift, ~cn);
    t_col[D] = rnd_term(vpe_all_val_q[C], ctrl_ope_shift, cn);
    for (int e = 0; e < 4; e++) begin
      iter_next[e] = vpe_all_val_q[e] + t_col[e][W:1] + W'(t_col[e][0]);
    end
  end

  // Select the value of each entry
  logic [3:0][W-1:0] init_val;
  logic [3:0][W-1:0] unload_val;
  assign init_val   = {DIAG_INIT, {W{1'b0}}, {W{1'b0}}, DIAG_INIT};
  assign unload_val = {next_vpe_val[1], vpe_all_val_q[D], next_vpe_val[0], vpe_all_val_q[B]};

  for (genvar e = 0; e < 4; e++) begin : g_entry
    always_ff @(posedge clk) begin
      if (ctrl_ope_iter) begin
        vpe_all_val_q[e] <= iter_next[e];
      end else if (ctrl_all_xchg) begin
        vpe_all_val_q[e] <= ctrl_all_shv ? rne_half(xchg_vpe_val[e]) : xchg_vpe_val[e];
      end else if (ctrl_dpe_init) begin
        vpe_all_val_q[e] <= init_val[e];
      end else if (ctrl_all_unload) begin
        vpe_all_val_q[e] <= unload_val[e];
      end
    end
  end

endmodule
