// CORDIC rotation micro-stage

module sdw_cordic_stage #(
    parameter type T = logic,
    parameter int unsigned W = 22,
    parameter int unsigned ZW = 24,
    parameter int unsigned SHIFT = 0,
    parameter logic [ZW-1:0] ATAN = '0
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 clr,
    input  logic                 in_valid,
    input  logic signed [ W-1:0] in_x,
    input  logic signed [ W-1:0] in_y,
    input  logic signed [ZW-1:0] in_z,
    input  T                     in_side,
    output logic                 out_valid,
    output logic signed [ W-1:0] out_x,
    output logic signed [ W-1:0] out_y,
    output logic signed [ZW-1:0] out_z,
    output T                     out_side
);

  logic signed [W-1:0] x_shifted;
  logic signed [W-1:0] y_shifted;
  logic                turn_up;

  assign x_shifted = in_x >>> SHIFT;
  assign y_shifted = in_y >>> SHIFT;
  assign turn_up   = !in_z[ZW-1];

  // Track the valid bit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (clr) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= in_valid;
    end
  end

  // Rotate toward zero residual angle
  always_ff @(posedge clk) begin
    if (in_valid) begin
      if (turn_up) begin
        out_x <= in_x - y_shifted;
        out_y <= in_y + x_shifted;
        out_z <= in_z - ATAN;
      end else begin
        out_x <= in_x + y_shifted;
        out_y <= in_y - x_shifted;
        out_z <= in_z + ATAN;
      end
      out_side <= in_side;
    end
  end

endmodule
