// Pipelined CORDIC rotator

module sdw_cordic_rot
  import sdw_cordic_pkg::*;
#(
    parameter type T = logic,
    parameter int unsigned IN_W = 16,
    parameter int unsigned FRAC = 4,
    parameter int unsigned W = 22,
    parameter int unsigned N_ITER = 16,
    localparam int unsigned ZW = CORDIC_ANGLE_W
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   clr,
    input  logic                   in_valid,
    input  logic signed [IN_W-1:0] in_i,
    input  logic signed [IN_W-1:0] in_q,
    input  logic        [  ZW-1:0] in_angle,
    input  T                       in_side,
    output logic                   out_valid,
    output logic signed [   W-1:0] out_x,
    output logic signed [   W-1:0] out_y,
    output T                       out_side
);

  localparam int unsigned QUAD_LSB = ZW - 2;

  logic signed [ W-1:0] x_start;
  logic signed [ W-1:0] y_start;
  logic        [   1:0] quadrant;

  logic                 valid_chain[N_ITER+1];
  logic signed [ W-1:0] x_chain    [N_ITER+1];
  logic signed [ W-1:0] y_chain    [N_ITER+1];
  logic signed [ZW-1:0] z_chain    [N_ITER+1];
  T                     side_chain [N_ITER+1];

  // Pick the nearest quarter turn
  assign quadrant = in_angle[ZW-1:QUAD_LSB] + 2'(in_angle[QUAD_LSB-1]);
  assign x_start  = W'(in_i) <<< FRAC;
  assign y_start  = W'(in_q) <<< FRAC;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_chain[0] <= 1'b0;
    end else if (clr) begin
      valid_chain[0] <= 1'b0;
    end else begin
      valid_chain[0] <= in_valid;
    end
  end

  // Turn by the quarter turns exactly and keep the signed residual
  always_ff @(posedge clk) begin
    if (in_valid) begin
      unique case (quadrant)
        2'd0: begin
          x_chain[0] <= x_start;
          y_chain[0] <= y_start;
        end
        2'd1: begin
          x_chain[0] <= -y_start;
          y_chain[0] <= x_start;
        end
        2'd2: begin
          x_chain[0] <= -x_start;
          y_chain[0] <= -y_start;
        end
        default: begin
          x_chain[0] <= y_start;
          y_chain[0] <= -x_start;
        end
      endcase
      z_chain[0]    <= ZW'(signed'(in_angle[QUAD_LSB-1:0]));
      side_chain[0] <= in_side;
    end
  end

  // Micro-rotations
  for (genvar s = 0; s < N_ITER; s++) begin : g_stage
    sdw_cordic_stage #(
        .T    (T),
        .W    (W),
        .ZW   (ZW),
        .SHIFT(s),
        .ATAN (CORDIC_ATAN[s])
    ) u_stage (
        .clk      (clk),
        .rst_n    (rst_n),
        .clr      (clr),
        .in_valid (valid_chain[s]),
        .in_x     (x_chain[s]),
        .in_y     (y_chain[s]),
        .in_z     (z_chain[s]),
        .in_side  (side_chain[s]),
        .out_valid(valid_chain[s+1]),
        .out_x    (x_chain[s+1]),
        .out_y    (y_chain[s+1]),
        .out_z    (z_chain[s+1]),
        .out_side (side_chain[s+1])
    );
  end

  assign out_valid = valid_chain[N_ITER];
  assign out_x     = x_chain[N_ITER];
  assign out_y     = y_chain[N_ITER];
  assign out_side  = side_chain[N_ITER];

endmodule
