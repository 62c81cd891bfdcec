// Centre entry scaling by sqrt 2

module sdw_rvt_root2
  import sdw_pkg::*;
#(
    parameter int unsigned IN_W  = MANT_W + 3,
    parameter int unsigned SUM_W = IN_W + 1
) (
    input  logic                     clk,
    input  logic                     sum_en,
    input  logic signed [  IN_W-1:0] part_a,
    input  logic signed [  IN_W-1:0] part_b,
    input  logic                     reduce_en,
    output logic signed [MANT_W-1:0] value
);

  // K = round(sqrt 2 * 2^24) = 2^25 - 2^23 - 2^21 + 2^19 + 2^17 + 2^11 + 2^9 - 2^5 + 2^3 - 2^1
  localparam int unsigned PROD_W = SUM_W + 26;
  localparam int unsigned N_DIGITS = 10;
  localparam int unsigned N_OPS = N_DIGITS + 1;
  localparam int unsigned ROUND_SHIFT = 28;
  localparam int DIGIT_SHIFT[N_DIGITS] = '{25, 23, 21, 19, 17, 11, 9, 5, 3, 1};
  localparam bit DIGIT_NEG[N_DIGITS] = '{0, 1, 1, 0, 0, 0, 0, 1, 0, 1};

  // Rounding half plus the +1 of every negated digit
  localparam logic [PROD_W-1:0] OFFSET = PROD_W'((64'd1 << (ROUND_SHIFT - 1)) + 64'd4);

  logic signed [ SUM_W-1:0] sum_q;
  logic        [PROD_W-1:0] op          [N_OPS];
  logic        [PROD_W-1:0] level1      [    8];
  logic        [PROD_W-1:0] level2      [    6];
  logic        [PROD_W-1:0] level3      [    4];
  logic        [PROD_W-1:0] level4      [    3];
  logic        [PROD_W-1:0] red_sum;
  logic        [PROD_W-1:0] red_carry;
  logic        [PROD_W-1:0] red_sum_q;
  logic        [PROD_W-1:0] red_carry_q;
  logic        [PROD_W-1:0] product;

  // Full adder row without carry propagation
  function automatic logic [1:0][PROD_W-1:0] compress(
      input logic [PROD_W-1:0] x, input logic [PROD_W-1:0] y, input logic [PROD_W-1:0] z);
    logic [1:0][PROD_W-1:0] out;
    out[0] = x ^ y ^ z;
    out[1] = ((x & y) | (x & z) | (y & z)) << 1;
    return out;
  endfunction

  // Add the two subarray sums
  always_ff @(posedge clk) begin
    if (sum_en) begin
      sum_q <= SUM_W'(part_a) + SUM_W'(part_b);
    end
  end

  // Form the shifted digits of the product
  always_comb begin
    for (int d = 0; d < N_DIGITS; d++) begin
      logic [PROD_W-1:0] term;
      term  = PROD_W'(sum_q) << DIGIT_SHIFT[d];
      op[d] = DIGIT_NEG[d] ? ~term : term;
    end
    op[N_DIGITS] = OFFSET;
  end

  // Reduce eleven operands to two
  always_comb begin
    logic [1:0][PROD_W-1:0] pair;
    for (int g = 0; g < 3; g++) begin
      pair = compress(op[3*g], op[3*g+1], op[3*g+2]);
      level1[2*g] = pair[0];
      level1[2*g+1] = pair[1];
    end
    level1[6] = op[9];
    level1[7] = op[10];

    for (int g = 0; g < 2; g++) begin
      pair = compress(level1[3*g], level1[3*g+1], level1[3*g+2]);
      level2[2*g] = pair[0];
      level2[2*g+1] = pair[1];
    end
    level2[4] = level1[6];
    level2[5] = level1[7];

    for (int g = 0; g < 2; g++) begin
      pair = compress(level2[3*g], level2[3*g+1], level2[3*g+2]);
      level3[2*g] = pair[0];
      level3[2*g+1] = pair[1];
    end

    pair = compress(level3[0], level3[1], level3[2]);
    level4[0] = pair[0];
    level4[1] = pair[1];
    level4[2] = level3[3];

    pair = compress(level4[0], level4[1], level4[2]);
    red_sum = pair[0];
    red_carry = pair[1];
  end

  always_ff @(posedge clk) begin
    if (reduce_en) begin
      red_sum_q   <= red_sum;
      red_carry_q <= red_carry;
    end
  end

  // Resolve the carries and drop the fraction
  assign product = red_sum_q + red_carry_q;
  assign value   = MANT_W'($signed(product) >>> ROUND_SHIFT);

endmodule
