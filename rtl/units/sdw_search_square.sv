// Square of a signed sum in two steps

module sdw_search_square #(
    parameter  int unsigned IN_W  = 28,
    localparam int unsigned OUT_W = 2 * IN_W
) (
    input  logic                    clk,
    input  logic        [      1:0] stage_en,
    input  logic signed [ IN_W-1:0] value,
    output logic        [OUT_W-1:0] square_q
);

  localparam int unsigned LOW_W = IN_W / 2;
  localparam int unsigned HIGH_W = IN_W - LOW_W;

  logic signed [    HIGH_W-1:0] high;
  logic        [     LOW_W-1:0] low;
  logic        [  2*HIGH_W-1:0] high_high_q;
  logic signed [HIGH_W+LOW_W:0] high_low_q;
  logic        [   2*LOW_W-1:0] low_low_q;

  assign high = value[IN_W-1:LOW_W];
  assign low  = value[LOW_W-1:0];

  // Form the partial products of the two halves
  sdw_search_fold #(
      .IN_W(HIGH_W)
  ) u_high (
      .clk     (clk),
      .en      (stage_en[0]),
      .value   (high),
      .square_q(high_high_q)
  );

  sdw_search_fold #(
      .IN_W  (LOW_W),
      .SIGNED(1'b0)
  ) u_low (
      .clk     (clk),
      .en      (stage_en[0]),
      .value   (low),
      .square_q(low_low_q)
  );

  always_ff @(posedge clk) begin
    if (stage_en[0]) begin
      high_low_q <= high * $signed({1'b0, low});
    end
  end

  // Join them, the cross term counted twice
  always_ff @(posedge clk) begin
    if (stage_en[1]) begin
      square_q <= OUT_W'({high_high_q, (2 * LOW_W)'(0)} + (OUT_W'(high_low_q) <<< (LOW_W + 1)) +
                         OUT_W'(low_low_q));
    end
  end

endmodule
