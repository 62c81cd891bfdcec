// Squared norm of a steering vector

module sdw_search_norm
  import sdw_pkg::*;
#(
    localparam int unsigned NORM_W = 2 * STEER_W + 2
) (
    input  logic                           clk,
    input  logic [       4:0]              stage_en,
    input  logic [N_HALF-1:0][STEER_W-1:0] cos_psi,
    input  logic [N_HALF-1:0][STEER_W-1:0] sin_psi,
    output logic [NORM_W-1:0]              norm_q
);

  localparam int unsigned LANES = 2 * N_HALF;
  localparam int unsigned SQ_W = 2 * STEER_W;

  logic [LANES-1:0][STEER_W-1:0] value;
  logic [LANES-1:0][   SQ_W-1:0] square;
  logic [LANES/2-1:0][NORM_W-1:0] sum2_q;
  logic [LANES/4-1:0][NORM_W-1:0] sum4_q;
  logic [LANES/8-1:0][NORM_W-1:0] sum8_q;

  assign value = {sin_psi, cos_psi};

  // Square every steering value
  for (genvar k = 0; k < LANES; k++) begin : g_lane
    sdw_search_fold #(
        .IN_W(STEER_W)
    ) u_square (
        .clk     (clk),
        .en      (stage_en[0]),
        .value   (value[k]),
        .square_q(square[k])
    );
  end

  // Add the squares in a tree
  always_ff @(posedge clk) begin
    if (stage_en[1]) begin
      for (int k = 0; k < LANES / 2; k++) begin
        sum2_q[k] <= NORM_W'(square[2*k]) + NORM_W'(square[2*k+1]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_en[2]) begin
      for (int k = 0; k < LANES / 4; k++) begin
        sum4_q[k] <= sum2_q[2*k] + sum2_q[2*k+1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_en[3]) begin
      for (int k = 0; k < LANES / 8; k++) begin
        sum8_q[k] <= sum4_q[2*k] + sum4_q[2*k+1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_en[4]) begin
      norm_q <= sum8_q[0] + sum8_q[1];
    end
  end

endmodule
