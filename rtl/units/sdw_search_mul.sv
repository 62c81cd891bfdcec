// Registered signed product

module sdw_search_mul #(
    parameter int unsigned A_W = 18,
    parameter int unsigned B_W = 19
) (
    input  logic                      clk,
    input  logic                      en,
    input  logic signed [    A_W-1:0] a,
    input  logic signed [    B_W-1:0] b,
    output logic signed [A_W+B_W-1:0] product_q
);

  always_ff @(posedge clk) begin
    if (en) begin
      product_q <= a * b;
    end
  end

endmodule
