// Jacobi off-diagonal element

module sdw_jac_ope #(
    parameter int unsigned W = 32,
    parameter int unsigned SHIFT_W = 6,
    parameter logic [3:0] XCHG_SHIFT = 4'hF
) (
    input  logic                      clk,
    input  logic                      ctrl_ope_iter,
    input  logic [SHIFT_W-1:0]        ctrl_ope_shift,
    input  logic                      ctrl_all_xchg,
    input  logic                      ctrl_all_sh,
    input  logic                      row_ope_sign_neg,
    input  logic                      col_ope_sign_neg,
    input  logic [        3:0]        load_ope_en,
    input  logic [        3:0][W-1:0] load_ope_val,
    input  logic [        3:0][W-1:0] xchg_ope_val,
    output logic [        3:0][W-1:0] ope_all_val_q
);

  localparam int unsigned A = 0;
  localparam int unsigned B = 1;
  localparam int unsigned C = 2;
  localparam int unsigned D = 3;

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

  // Sum a value and three terms in carry-save form
  function automatic logic [W-1:0] sum4(input logic [W-1:0] base, input logic [W:0] t1,
                                        input logic [W:0] t2, input logic [W:0] t3);
    return base + t1[W:1] + t2[W:1] + t3[W:1] + W'(t1[0]) + W'(t2[0]) + W'(t3[0]);
  endfunction

  // Decode the term signs
  logic rn;
  logic cn;
  logic pn;
  assign rn = row_ope_sign_neg;
  assign cn = col_ope_sign_neg;
  assign pn = row_ope_sign_neg ^ col_ope_sign_neg;

  // Shift every value by i and 2i
  logic [SHIFT_W-1:0] shift2;
  assign shift2 = ctrl_ope_shift << 1;

  logic [3:0][W:0] t_rc;
  logic [3:0][W:0] t_cc;
  logic [3:0][W:0] t_rr;
  always_comb begin
    // a' = a - gr c - gc b + gr gc d
    t_rr[A] = rnd_term(ope_all_val_q[C], ctrl_ope_shift, ~rn);
    t_cc[A] = rnd_term(ope_all_val_q[B], ctrl_ope_shift, ~cn);
    t_rc[A] = rnd_term(ope_all_val_q[D], shift2, pn);
    // b' = b + gc a - gr d - gr gc c
    t_cc[B] = rnd_term(ope_all_val_q[A], ctrl_ope_shift, cn);
    t_rr[B] = rnd_term(ope_all_val_q[D], ctrl_ope_shift, ~rn);
    t_rc[B] = rnd_term(ope_all_val_q[C], shift2, ~pn);
    // c' = c + gr a - gc d - gr gc b
    t_rr[C] = rnd_term(ope_all_val_q[A], ctrl_ope_shift, rn);
    t_cc[C] = rnd_term(ope_all_val_q[D], ctrl_ope_shift, ~cn);
    t_rc[C] = rnd_term(ope_all_val_q[B], shift2, ~pn);
    // d' = d + gc c + gr b + gr gc a
    t_cc[D] = rnd_term(ope_all_val_q[C], ctrl_ope_shift, cn);
    t_rr[D] = rnd_term(ope_all_val_q[B], ctrl_ope_shift, rn);
    t_rc[D] = rnd_term(ope_all_val_q[A], shift2, pn);
  end

  // Update, exchange or load each value
  for (genvar e = 0; e < 4; e++) begin : g_entry
    logic [W-1:0] iter_next;
    logic [W-1:0] xchg_next;

    assign iter_next = sum4(ope_all_val_q[e], t_rr[e], t_cc[e], t_rc[e]);
    assign xchg_next = (XCHG_SHIFT[e] && ctrl_all_sh) ? rne_half(xchg_ope_val[e]) : xchg_ope_val[e];

    always_ff @(posedge clk) begin
      if (ctrl_ope_iter) begin
        ope_all_val_q[e] <= iter_next;
      end else if (ctrl_all_xchg) begin
        ope_all_val_q[e] <= xchg_next;
      end else if (load_ope_en[e]) begin
        ope_all_val_q[e] <= load_ope_val[e];
      end
    end
  end

endmodule
