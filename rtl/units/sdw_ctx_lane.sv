// Context merge lane

module sdw_ctx_lane
  import sdw_pkg::*;
#(
    parameter int unsigned IN_W = MANT_W,
    parameter int unsigned OUT_W = MANT_W,
    localparam int unsigned SUM_W = IN_W + CTX_GUARD + 2,
    localparam int unsigned SHIFT_W = 5
) (
    input  logic                       clk,
    input  logic                       lane_issue,
    input  logic signed [    IN_W-1:0] lane_context,
    input  logic signed [    IN_W-1:0] lane_packet,
    input  logic                       lane_merge,
    input  logic        [FORGET_W-1:0] lane_forget,
    input  logic        [ SHIFT_W-1:0] lane_align_context,
    input  logic        [ SHIFT_W-1:0] lane_align_packet,
    input  logic signed [         5:0] lane_norm,
    output logic signed [   SUM_W-1:0] lane_sum,
    output logic signed [   OUT_W-1:0] lane_result
);

  localparam int unsigned WIDE_W = SUM_W + 22;
  localparam logic signed [OUT_W-1:0] OUT_MAX = {1'b0, {(OUT_W - 1) {1'b1}}};
  localparam logic signed [OUT_W-1:0] OUT_MIN = {1'b1, {(OUT_W - 1) {1'b0}}};

  logic signed [IN_W-1:0] context_s1;
  logic signed [IN_W-1:0] packet_s1;
  logic signed [SUM_W-1:0] forget_s2;
  logic signed [SUM_W-1:0] packet_s2;
  logic signed [SUM_W-1:0] forget_s3;
  logic signed [SUM_W-1:0] packet_s3;
  logic signed [SUM_W-1:0] sum_s4;
  logic signed [SUM_W:0] round_s5;
  logic signed [OUT_W-1:0] result_s6;

  logic signed [SUM_W-1:0] context_guard;
  logic signed [SUM_W-1:0] packet_guard;
  logic signed [SUM_W-1:0] forget_value;
  logic signed [SUM_W:0] round_bit;
  logic signed [WIDE_W-1:0] shifted;

  // Register the operands
  always_ff @(posedge clk) begin
    if (lane_issue) begin
      context_s1 <= lane_context;
      packet_s1  <= lane_packet;
    end
  end

  // Apply the forgetting factor
  assign context_guard = SUM_W'(context_s1) <<< CTX_GUARD;
  assign packet_guard  = SUM_W'(packet_s1) <<< CTX_GUARD;

  assign forget_value  = context_guard - (context_guard >>> lane_forget);

  always_ff @(posedge clk) begin
    forget_s2 <= lane_merge ? forget_value : SUM_W'(0);
    packet_s2 <= packet_guard;
  end

  // Align to the larger exponent
  always_ff @(posedge clk) begin
    forget_s3 <= forget_s2 >>> lane_align_context;
    packet_s3 <= packet_s2 >>> lane_align_packet;
  end

  // Add
  always_ff @(posedge clk) begin
    sum_s4 <= forget_s3 + packet_s3;
  end

  assign lane_sum = sum_s4;

  // Add the rounding bit of a right shift
  always_comb begin
    round_bit = '0;
    if (lane_norm > 0) begin
      round_bit = (SUM_W + 1)'(1) <<< 6'(lane_norm - 6'sd1);
    end
  end

  always_ff @(posedge clk) begin
    round_s5 <= (SUM_W + 1)'(sum_s4) + round_bit;
  end

  // Shift to the normalized position and saturate
  always_comb begin
    if (lane_norm > 0) begin
      shifted = WIDE_W'(round_s5) >>> 6'(lane_norm);
    end else begin
      shifted = WIDE_W'(round_s5) <<< 6'(-lane_norm);
    end
  end

  always_ff @(posedge clk) begin
    if (shifted > WIDE_W'(OUT_MAX)) begin
      result_s6 <= OUT_MAX;
    end else if (shifted < WIDE_W'(OUT_MIN)) begin
      result_s6 <= OUT_MIN;
    end else begin
      result_s6 <= OUT_W'(shifted);
    end
  end

  assign lane_result = result_s6;

endmodule
