// Interpolated sine lookup

module sdw_steer_sine
  import sdw_pkg::*;
#(
    parameter int unsigned TURN_W = 22
) (
    input  logic                      clk,
    input  logic                      table_en,
    input  logic                      interp_en,
    input  logic                      sum_en,
    input  logic        [ TURN_W-1:0] phase,
    output logic signed [STEER_W-1:0] value
);

  localparam int unsigned QUAD_W = TURN_W - 2;
  localparam int unsigned INDEX_W = 10;
  localparam int unsigned FRAC_W = QUAD_W - (INDEX_W - 1);
  localparam int unsigned BASE_W = 18;
  localparam int unsigned DELTA_W = 9;
  localparam int unsigned PROD_W = DELTA_W + FRAC_W;

  logic [QUAD_W:0] fold;
  logic [INDEX_W-1:0] rom_index;
  logic [BASE_W-1:0] rom_base;
  logic [DELTA_W-1:0] rom_delta;

  logic [BASE_W-1:0] table_base_q;
  logic [DELTA_W-1:0] table_delta_q;
  logic [FRAC_W-1:0] table_frac_q;
  logic table_neg_q;

  logic [BASE_W-1:0] interp_base_q;
  logic [PROD_W-1:0] interp_prod_q;
  logic interp_neg_q;

  logic [STEER_W-1:0] magnitude;

  // Fold into the first quadrant
  always_comb begin
    if (phase[QUAD_W]) begin
      fold = (QUAD_W + 1)'(1 << QUAD_W) - {1'b0, phase[QUAD_W-1:0]};
    end else begin
      fold = {1'b0, phase[QUAD_W-1:0]};
    end
  end

  assign rom_index = fold[QUAD_W-:INDEX_W];

  sdw_sine_rom u_rom (
      .index(rom_index),
      .base (rom_base),
      .delta(rom_delta)
  );

  // Read the table
  always_ff @(posedge clk) begin
    if (table_en) begin
      table_base_q  <= rom_base;
      table_delta_q <= rom_delta;
      table_frac_q  <= fold[FRAC_W-1:0];
      table_neg_q   <= phase[TURN_W-1];
    end
  end

  // Scale the slope
  always_ff @(posedge clk) begin
    if (interp_en) begin
      interp_base_q <= table_base_q;
      interp_prod_q <= PROD_W'(table_delta_q) * PROD_W'(table_frac_q);
      interp_neg_q  <= table_neg_q;
    end
  end

  // Add the rounded step and apply the sign
  assign magnitude = STEER_W'(interp_base_q) +
      STEER_W'((interp_prod_q + PROD_W'(1 << (FRAC_W - 1))) >> FRAC_W);

  always_ff @(posedge clk) begin
    if (sum_en) begin
      value <= interp_neg_q ? -magnitude : magnitude;
    end
  end

endmodule
