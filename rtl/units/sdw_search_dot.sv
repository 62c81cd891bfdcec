// Rounded dot product of a subspace half and a steering half

module sdw_search_dot
  import sdw_pkg::*;
#(
    localparam int unsigned PQ_W = 27
) (
    input  logic                                   clk,
    input  logic        [       3:0]               stage_en,
    input  logic        [N_HALF-1:0][SUBVEC_W-1:0] entry,
    input  logic        [N_HALF-1:0][ STEER_W-1:0] steer,
    output logic signed [  PQ_W-1:0]               dot_q
);

  localparam int unsigned PROD_W = SUBVEC_W + STEER_W;
  localparam int unsigned SUM2_W = PROD_W + 1;
  localparam int unsigned SUM4_W = PROD_W + 2;
  localparam int unsigned SUM8_W = PROD_W + 3;
  localparam int unsigned ROUND_SHIFT = 9;

  logic [  N_HALF-1:0][PROD_W-1:0] product;
  logic [N_HALF/2-1:0][SUM2_W-1:0] sum2_q;
  logic [N_HALF/4-1:0][SUM4_W-1:0] sum4_q;

  // Multiply lane by lane
  for (genvar k = 0; k < N_HALF; k++) begin : g_lane
    sdw_search_mul #(
        .A_W(SUBVEC_W),
        .B_W(STEER_W)
    ) u_mul (
        .clk      (clk),
        .en       (stage_en[0]),
        .a        (entry[k]),
        .b        (steer[k]),
        .product_q(product[k])
    );
  end

  // Add in pairs, then in fours
  always_ff @(posedge clk) begin
    if (stage_en[1]) begin
      for (int k = 0; k < N_HALF / 2; k++) begin
        sum2_q[k] <= SUM2_W'($signed(product[2*k])) + SUM2_W'($signed(product[2*k+1]));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_en[2]) begin
      for (int k = 0; k < N_HALF / 4; k++) begin
        sum4_q[k] <= SUM4_W'($signed(sum2_q[2*k])) + SUM4_W'($signed(sum2_q[2*k+1]));
      end
    end
  end

  // Finish the sum and round to 24 fraction bits
  always_ff @(posedge clk) begin
    if (stage_en[3]) begin
      dot_q <= PQ_W'((SUM8_W'($signed(sum4_q[0])) + SUM8_W'($signed(sum4_q[1])) +
                      SUM8_W'(1 << (ROUND_SHIFT - 1))) >>> ROUND_SHIFT);
    end
  end

endmodule
