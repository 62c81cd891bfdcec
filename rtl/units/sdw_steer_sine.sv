// Sine and cosine of one phase

module sdw_steer_sine
  import sdw_pkg::*;
#(
    parameter int unsigned TURN_W = 22,
    parameter bit          COSINE = 1'b1
) (
    input  logic                      clk,
    input  logic                      table_en,
    input  logic                      interp_en,
    input  logic                      sum_en,
    input  logic        [ TURN_W-1:0] phase,
    output logic signed [STEER_W-1:0] sin_value,
    output logic signed [STEER_W-1:0] cos_value
);

  localparam int unsigned OCTANT_W = TURN_W - 3;
  localparam int unsigned INDEX_W = 6;
  localparam int unsigned BEND_INDEX_W = 6;
  localparam int unsigned BEND_W = 8;
  localparam int unsigned CELL_W = OCTANT_W - INDEX_W;
  localparam int unsigned OFFSET_W = CELL_W + 1;
  localparam int unsigned GUARD_W = 2;
  localparam int unsigned TABLE_W = STEER_FRAC + GUARD_W;
  localparam int unsigned OPERAND_W = TABLE_W + 1;
  localparam int unsigned TWO_PI = 25736;
  localparam int unsigned TWO_PI_SHIFT = 12;
  localparam int unsigned STEP_PROD_W = OFFSET_W + 16;
  localparam int unsigned STEP_W = OFFSET_W + 3;
  localparam int unsigned PROD_W = OPERAND_W + STEP_W;
  localparam int unsigned BEND_PROD_W = OPERAND_W + BEND_W + 1;
  localparam int unsigned STEP_SHIFT = 23;
  localparam int unsigned OUT_SHIFT = STEP_SHIFT + GUARD_W;
  localparam int unsigned SUM_W = OPERAND_W + STEP_SHIFT + 1;
  localparam logic signed [SUM_W-1:0] SUM_ROUND = SUM_W'(1 << (OUT_SHIFT - 1));

  logic        [             2:0] octant;
  logic        [    OCTANT_W-1:0] rest;
  logic        [     INDEX_W-1:0] rom_index;
  logic signed [    OFFSET_W-1:0] offset;
  logic signed [ STEP_PROD_W-1:0] step_prod;
  logic        [     TABLE_W-1:0] rom_sin;
  logic        [     TABLE_W-1:0] rom_cos;
  logic        [BEND_INDEX_W-1:0] bend_index;
  logic        [      BEND_W-1:0] rom_bend;
  logic                           swap;
  logic                           sin_neg;
  logic signed [   OPERAND_W-1:0] table_sin_base;
  logic signed [   OPERAND_W-1:0] table_sin_factor;

  logic signed [   OPERAND_W-1:0] table_sin_base_q;
  logic signed [   OPERAND_W-1:0] table_sin_factor_q;
  logic signed [      STEP_W-1:0] table_step_q;
  logic        [      BEND_W-1:0] table_bend_q;

  logic signed [   OPERAND_W-1:0] interp_sin_base_q;
  logic signed [      PROD_W-1:0] interp_sin_prod_q;
  logic signed [ BEND_PROD_W-1:0] interp_sin_bend_q;

  logic signed [       SUM_W-1:0] sin_sum;

  // Mirror odd octants onto the first
  assign octant = phase[TURN_W-1-:3];
  assign rest = phase[OCTANT_W-1:0] ^ {OCTANT_W{octant[0]}};
  assign rom_index = rest[OCTANT_W-1-:INDEX_W];

  // Take the offset from the cell centre in half phase steps. Inverting the
  // residual mirrors the offset exactly, because the offset is odd.
  assign offset = {~rest[CELL_W-1], rest[CELL_W-2:0], 1'b1};
  assign step_prod = offset * $signed(STEP_PROD_W'(TWO_PI));

  // Index the bend by the offset magnitude. Inverting a negative odd offset
  // gives its magnitude minus one, which leaves the upper bits unchanged.
  assign bend_index = offset[CELL_W-1-:BEND_INDEX_W] ^ {BEND_INDEX_W{offset[CELL_W]}};

  sdw_sine_rom u_rom (
      .index     (rom_index),
      .bend_index(bend_index),
      .sin_cell  (rom_sin),
      .cos_cell  (rom_cos),
      .bend      (rom_bend)
  );

  // Pick the octant's columns and signs
  assign swap = octant[0] ^ octant[1];
  assign sin_neg = octant[2];

  always_comb begin
    table_sin_base   = $signed({1'b0, swap ? rom_cos : rom_sin});
    table_sin_factor = $signed({1'b0, swap ? rom_sin : rom_cos});
    if (sin_neg) begin
      table_sin_base = -table_sin_base;
    end
    if (sin_neg ^ swap) begin
      table_sin_factor = -table_sin_factor;
    end
  end

  // Register the table stage
  always_ff @(posedge clk) begin
    if (table_en) begin
      table_sin_base_q   <= table_sin_base;
      table_sin_factor_q <= table_sin_factor;
      table_step_q       <= STEP_W'(step_prod >>> TWO_PI_SHIFT);
      table_bend_q       <= rom_bend;
    end
  end

  // Scale the step and the bend
  always_ff @(posedge clk) begin
    if (interp_en) begin
      interp_sin_base_q <= table_sin_base_q;
      interp_sin_prod_q <= PROD_W'(table_sin_factor_q) * PROD_W'(table_step_q);
      interp_sin_bend_q <= BEND_PROD_W'(table_sin_base_q) * $signed(BEND_PROD_W'(table_bend_q));
    end
  end

  // Add the step, take off the bend and round
  assign sin_sum = {interp_sin_base_q[OPERAND_W-1], interp_sin_base_q, STEP_SHIFT'(0)} +
      SUM_W'(interp_sin_prod_q) - SUM_W'(interp_sin_bend_q) + SUM_ROUND;

  always_ff @(posedge clk) begin
    if (sum_en) begin
      sin_value <= STEER_W'(sin_sum >>> OUT_SHIFT);
    end
  end

  // Build the cosine half where it is used
  if (COSINE) begin : g_cos
    logic signed [  OPERAND_W-1:0] table_cos_base;
    logic signed [  OPERAND_W-1:0] table_cos_factor;
    logic signed [  OPERAND_W-1:0] table_cos_base_q;
    logic signed [  OPERAND_W-1:0] table_cos_factor_q;
    logic signed [  OPERAND_W-1:0] interp_cos_base_q;
    logic signed [     PROD_W-1:0] interp_cos_prod_q;
    logic signed [BEND_PROD_W-1:0] interp_cos_bend_q;
    logic signed [      SUM_W-1:0] cos_sum;
    logic                          cos_neg;

    assign cos_neg = octant[1] ^ octant[2];

    always_comb begin
      table_cos_base   = $signed({1'b0, swap ? rom_sin : rom_cos});
      table_cos_factor = $signed({1'b0, swap ? rom_cos : rom_sin});
      if (cos_neg) begin
        table_cos_base = -table_cos_base;
      end
      if (!(cos_neg ^ swap)) begin
        table_cos_factor = -table_cos_factor;
      end
    end

    always_ff @(posedge clk) begin
      if (table_en) begin
        table_cos_base_q   <= table_cos_base;
        table_cos_factor_q <= table_cos_factor;
      end
    end

    always_ff @(posedge clk) begin
      if (interp_en) begin
        interp_cos_base_q <= table_cos_base_q;
        interp_cos_prod_q <= PROD_W'(table_cos_factor_q) * PROD_W'(table_step_q);
        interp_cos_bend_q <= BEND_PROD_W'(table_cos_base_q) * $signed(BEND_PROD_W'(table_bend_q));
      end
    end

    assign cos_sum = {interp_cos_base_q[OPERAND_W-1], interp_cos_base_q, STEP_SHIFT'(0)} +
        SUM_W'(interp_cos_prod_q) - SUM_W'(interp_cos_bend_q) + SUM_ROUND;

    always_ff @(posedge clk) begin
      if (sum_en) begin
        cos_value <= STEER_W'(cos_sum >>> OUT_SHIFT);
      end
    end
  end else begin : g_no_cos
    assign cos_value = '0;
  end

endmodule
