// Track shared multiplier with rounding

module sdw_track_mul #(
    parameter  int unsigned A_W     = 19,
    parameter  int unsigned LIMB_W  = 17,
    parameter  int unsigned B_W     = 2 * LIMB_W + 1,
    parameter  int unsigned ACC_W   = 52,
    parameter  int unsigned RES_W   = 36,
    localparam int unsigned SHIFT_W = $clog2(ACC_W)
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      clr,
    input  logic                      start,
    input  logic signed [    A_W-1:0] start_a,
    input  logic signed [    B_W-1:0] start_b,
    input  logic        [SHIFT_W-1:0] start_shift,
    input  logic signed [  ACC_W-1:0] start_bias,
    output logic                      done,
    output logic signed [  RES_W-1:0] result
);

  localparam int unsigned PROD_W = A_W + LIMB_W + 1;

  typedef enum logic [2:0] {
    M_IDLE,
    M_LOW,
    M_HIGH,
    M_ADD,
    M_SHIFT
  } mul_state_e;

  mul_state_e state_q;
  logic signed [A_W-1:0] a_q;
  logic signed [B_W-1:0] b_q;
  logic [SHIFT_W-1:0] shift_q;
  logic signed [ACC_W-1:0] acc_q;
  logic signed [PROD_W-1:0] prod_q;
  logic signed [RES_W-1:0] result_q;
  logic done_q;

  logic signed [LIMB_W:0] limb;
  logic signed [ACC_W-1:0] addend;
  logic signed [ACC_W-1:0] shifted;
  logic shifted_fits;

  // Step through both limbs of b
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= M_IDLE;
      done_q  <= 1'b0;
    end else if (clr) begin
      state_q <= M_IDLE;
      done_q  <= 1'b0;
    end else begin
      done_q <= (state_q == M_SHIFT);
      unique case (state_q)
        M_IDLE:  if (start) state_q <= M_LOW;
        M_LOW:   state_q <= M_HIGH;
        M_HIGH:  state_q <= M_ADD;
        M_ADD:   state_q <= M_SHIFT;
        M_SHIFT: state_q <= M_IDLE;
        default: state_q <= M_IDLE;
      endcase
    end
  end

  // Select the unsigned low limb or the signed high limb
  assign limb   = (state_q == M_LOW) ? $signed({1'b0, b_q[LIMB_W-1:0]}) : b_q[B_W-1:LIMB_W];

  // Multiply one limb a cycle and accumulate onto the bias
  assign addend = (state_q == M_ADD) ? ACC_W'(prod_q) <<< LIMB_W : ACC_W'(prod_q);

  always_ff @(posedge clk) begin
    if (start && state_q == M_IDLE) begin
      a_q     <= start_a;
      b_q     <= start_b;
      shift_q <= start_shift;
      acc_q   <= start_bias;
    end
    if (state_q == M_LOW || state_q == M_HIGH) begin
      prod_q <= a_q * limb;
    end
    if (state_q == M_HIGH || state_q == M_ADD) begin
      acc_q <= acc_q + addend;
    end
  end

  // Shift right and clamp to the result width
  // The clamp keeps the sign of an out-of-range value, and every user saturates its sum, so a
  // clamped value gives the same saturated result as the full one.
  assign shifted = acc_q >>> shift_q;
  assign shifted_fits = (shifted[ACC_W-1:RES_W-1] == '0) || (shifted[ACC_W-1:RES_W-1] == '1);

  always_ff @(posedge clk) begin
    if (state_q == M_SHIFT) begin
      if (shifted_fits) begin
        result_q <= shifted[RES_W-1:0];
      end else begin
        result_q <= shifted[ACC_W-1] ? {1'b1, {(RES_W - 1) {1'b0}}} : {1'b0, {(RES_W - 1) {1'b1}}};
      end
    end
  end

  assign done   = done_q;
  assign result = result_q;

endmodule
