// Jacobi diagonal element

module sdw_jac_dpe #(
    parameter int unsigned W = 32,
    parameter int unsigned SHIFT_W = 6
) (
    input  logic                      clk,
    input  logic                      ctrl_dpe_iter,
    input  logic        [SHIFT_W-1:0] ctrl_dpe_shift,
    input  logic        [SHIFT_W-1:0] ctrl_dpe_shift_m1,
    input  logic                      ctrl_dpe_conv,
    input  logic                      ctrl_all_xchg,
    input  logic                      ctrl_dpe_init,
    input  logic                      ctrl_all_sh,
    input  logic                      ctrl_all_unload,
    input  logic                      load_dpe_a_en,
    input  logic                      load_dpe_b_en,
    input  logic                      load_dpe_d_en,
    input  logic signed [      W-1:0] load_dpe_a,
    input  logic signed [      W-1:0] load_dpe_b,
    input  logic signed [      W-1:0] load_dpe_d,
    input  logic signed [      W-1:0] xchg_dpe_a,
    input  logic signed [      W-1:0] xchg_dpe_b,
    input  logic signed [      W-1:0] xchg_dpe_d,
    input  logic signed [      W-1:0] next_dpe_a,
    output logic                      dpe_all_sign_neg_q,
    output logic signed [      W-1:0] dpe_all_a_q,
    output logic signed [      W-1:0] dpe_all_b_q,
    output logic signed [      W-1:0] dpe_all_d_q
);

  localparam int unsigned ITER = 22;
  // Steer an identity block with the signs of the vector (1, 0), bit i-1 set where g_i = -1.
  // Its X and Y stay zero, so the sign rule alone would rotate it by -54.9 degrees.
  localparam logic [ITER-1:0] ZERO_SIGNS_NEG = 22'h3E57C1;
  localparam int unsigned SUM_W = W + 2;

  logic signed [W-1:0] s_q;
  logic signed [W-1:0] x_q;
  logic signed [W-1:0] y_q;
  logic                zero_q;

  // Round and shift one operand, negated on request
  function automatic logic [W:0] rnd_term(input logic signed [W-1:0] z, input logic [SHIFT_W-1:0] k,
                                          input logic neg);
    logic signed [W:0] wide;
    wide = $signed({z, 1'b0}) >>> k;
    return {wide[W:1] ^ {W{neg}}, wide[0] ^ neg};
  endfunction

  // Round half to even by one or two bits
  function automatic logic signed [W-1:0] rne_shift(input logic signed [W-1:0] z, input logic two);
    logic signed [W-1:0] q;
    logic half;
    logic sticky;
    logic round_up;
    q = two ? (z >>> 2) : (z >>> 1);
    half = two ? z[1] : z[0];
    sticky = two & z[0];
    round_up = half & (sticky | q[0]);
    return q + W'(round_up);
  endfunction

  // Choose the sign of this iteration
  logic sign_neg;
  logic [4:0] sign_index;
  always_comb begin
    sign_index = 5'(ctrl_dpe_shift_m1);
    if (zero_q && ctrl_dpe_shift_m1 != '0) begin
      sign_neg = ZERO_SIGNS_NEG[sign_index];
    end else begin
      sign_neg = ~(x_q[W-1] ^ y_q[W-1]);
    end
  end

  // Form the micro-rotation terms
  logic [W:0] x_self;
  logic [W:0] x_cross;
  logic [W:0] y_self;
  logic [W:0] y_cross;
  logic [W:0] s_self;
  always_comb begin
    x_self  = rnd_term(x_q, ctrl_dpe_shift << 1, 1'b1);
    x_cross = rnd_term(y_q, ctrl_dpe_shift_m1, ~sign_neg);
    y_self  = rnd_term(y_q, ctrl_dpe_shift << 1, 1'b1);
    y_cross = rnd_term(x_q, ctrl_dpe_shift_m1, sign_neg);
    s_self  = rnd_term(s_q, ctrl_dpe_shift << 1, 1'b0);
  end

  // Sum each update in carry-save form
  logic signed [W-1:0] x_next;
  logic signed [W-1:0] y_next;
  logic signed [W-1:0] s_next;
  always_comb begin
    x_next = x_q + x_self[W:1] + x_cross[W:1] + W'(x_self[0]) + W'(x_cross[0]);
    y_next = y_q + y_self[W:1] + y_cross[W:1] + W'(y_self[0]) + W'(y_cross[0]);
    s_next = s_q + s_self[W:1] + W'(s_self[0]);
  end

  // Convert back to the block with the step's shift
  logic signed [SUM_W-1:0] a_sum;
  logic signed [SUM_W-1:0] d_sum;
  logic signed [W-1:0] a_conv;
  logic signed [W-1:0] d_conv;
  logic signed [W-1:0] b_conv;
  always_comb begin
    a_sum  = SUM_W'(s_q) + SUM_W'(x_q) + (ctrl_all_sh ? SUM_W'(2) : SUM_W'(1));
    d_sum  = SUM_W'(s_q) - SUM_W'(x_q) + (ctrl_all_sh ? SUM_W'(1) : SUM_W'(0));
    a_conv = ctrl_all_sh ? W'(a_sum >>> 2) : W'(a_sum >>> 1);
    d_conv = ctrl_all_sh ? W'(d_sum >>> 2) : W'(d_sum >>> 1);
    b_conv = rne_shift(y_q, ctrl_all_sh);
  end

  // Select the block that forms S, X and Y
  logic signed [W-1:0] form_a;
  logic signed [W-1:0] form_b;
  logic signed [W-1:0] form_d;
  always_comb begin
    if (ctrl_dpe_init) begin
      form_a = dpe_all_a_q;
      form_b = dpe_all_b_q;
      form_d = dpe_all_d_q;
    end else begin
      form_a = xchg_dpe_a;
      form_b = ctrl_all_sh ? rne_shift(xchg_dpe_b, 1'b0) : xchg_dpe_b;
      form_d = xchg_dpe_d;
    end
  end

  // Iterate or form the working values
  always_ff @(posedge clk) begin
    if (ctrl_dpe_iter) begin
      s_q <= s_next;
      x_q <= x_next;
      y_q <= y_next;
    end else if (ctrl_all_xchg || ctrl_dpe_init) begin
      s_q <= form_a + form_d;
      x_q <= form_a - form_d;
      y_q <= form_b <<< 1;
    end
  end

  // Note the identity block at the first iteration
  always_ff @(posedge clk) begin
    if (ctrl_dpe_iter && ctrl_dpe_shift_m1 == '0) begin
      zero_q <= (x_q == '0) && (y_q == '0);
    end
  end

  // Register the sign for the row and column
  always_ff @(posedge clk) begin
    if (ctrl_dpe_iter) begin
      dpe_all_sign_neg_q <= sign_neg;
    end
  end

  // Load, convert or shift out the block
  always_ff @(posedge clk) begin
    if (ctrl_dpe_conv) begin
      dpe_all_a_q <= a_conv;
      dpe_all_b_q <= b_conv;
      dpe_all_d_q <= d_conv;
    end else if (ctrl_all_unload) begin
      dpe_all_a_q <= dpe_all_d_q;
      dpe_all_d_q <= next_dpe_a;
    end else begin
      if (load_dpe_a_en) dpe_all_a_q <= load_dpe_a;
      if (load_dpe_b_en) dpe_all_b_q <= load_dpe_b;
      if (load_dpe_d_en) dpe_all_d_q <= load_dpe_d;
    end
  end

endmodule
