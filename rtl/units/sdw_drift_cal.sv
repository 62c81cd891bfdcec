// Calibration multiply and gain removal

module sdw_drift_cal
  import sdw_pkg::*;
  import sdw_cordic_pkg::*;
#(
    parameter type T = logic,
    parameter int unsigned ROT_W = 22,
    parameter int unsigned ROT_FRAC = 4
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      clr,
    input  logic                      in_valid,
    input  logic signed   [ROT_W-1:0] in_x,
    input  logic signed   [ROT_W-1:0] in_y,
    input  sdw_cal_coef_t             in_coef,
    input  T                          in_side,
    output logic                      out_valid,
    output logic signed   [ IQ_W-1:0] out_i,
    output logic signed   [ IQ_W-1:0] out_q,
    output T                          out_side
);

  localparam int unsigned PROD_W = ROT_W + CAL_W;
  localparam int unsigned SUM_SHIFT = 8;
  localparam int unsigned SUM_W = PROD_W + 1 - SUM_SHIFT;
  localparam int unsigned LOW_W = 15;
  localparam int unsigned HIGH_W = SUM_W - LOW_W;
  localparam int unsigned K_W = CORDIC_KINV_W + 1;
  localparam int unsigned SCALED_W = SUM_W + K_W;
  localparam int unsigned OUT_SHIFT = ROT_FRAC + CAL_FRAC - SUM_SHIFT + CORDIC_KINV_FRAC;
  localparam int unsigned STAGES = 5;
  localparam logic signed [K_W-1:0] KINV = K_W'(CORDIC_KINV);
  localparam logic signed [SCALED_W-1:0] HALF = SCALED_W'(1) <<< (OUT_SHIFT - 1);
  localparam logic signed [SCALED_W-OUT_SHIFT-1:0] OUT_MAX = (1 <<< (IQ_W - 1)) - 1;
  localparam logic signed [SCALED_W-OUT_SHIFT-1:0] OUT_MIN = -(1 <<< (IQ_W - 1));

  logic        [            STAGES-1:0] valid_q;
  T                                     side_q     [STAGES];

  logic signed [            PROD_W-1:0] xi_s1;
  logic signed [            PROD_W-1:0] yq_s1;
  logic signed [            PROD_W-1:0] xq_s1;
  logic signed [            PROD_W-1:0] yi_s1;
  logic signed [             SUM_W-1:0] re_s2;
  logic signed [             SUM_W-1:0] im_s2;
  logic signed [        HIGH_W+K_W-1:0] re_high_s3;
  logic signed [         LOW_W+K_W-1:0] re_low_s3;
  logic signed [        HIGH_W+K_W-1:0] im_high_s3;
  logic signed [         LOW_W+K_W-1:0] im_low_s3;
  logic signed [          SCALED_W-1:0] re_s4;
  logic signed [          SCALED_W-1:0] im_s4;
  logic signed [SCALED_W-OUT_SHIFT-1:0] re_round;
  logic signed [SCALED_W-OUT_SHIFT-1:0] im_round;

  // Move valid and side band along
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (clr) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    side_q[0] <= in_side;
    for (int s = 1; s < STAGES; s++) begin
      side_q[s] <= side_q[s-1];
    end
  end

  // Stage 1: complex products
  always_ff @(posedge clk) begin
    xi_s1 <= PROD_W'(in_x) * PROD_W'(in_coef.i);
    yq_s1 <= PROD_W'(in_y) * PROD_W'(in_coef.q);
    xq_s1 <= PROD_W'(in_x) * PROD_W'(in_coef.q);
    yi_s1 <= PROD_W'(in_y) * PROD_W'(in_coef.i);
  end

  // Stage 2: sum and drop guard bits
  always_ff @(posedge clk) begin
    re_s2 <= SUM_W'(((PROD_W + 1)'(xi_s1) - (PROD_W + 1)'(yq_s1)) >>> SUM_SHIFT);
    im_s2 <= SUM_W'(((PROD_W + 1)'(xq_s1) + (PROD_W + 1)'(yi_s1)) >>> SUM_SHIFT);
  end

  // Stage 3: remove the rotator gain in two partial products
  always_ff @(posedge clk) begin
    re_high_s3 <= (HIGH_W + K_W)'(signed'(re_s2[SUM_W-1:LOW_W])) * (HIGH_W + K_W)'(KINV);
    im_high_s3 <= (HIGH_W + K_W)'(signed'(im_s2[SUM_W-1:LOW_W])) * (HIGH_W + K_W)'(KINV);
    re_low_s3  <= (LOW_W + K_W)'(signed'({1'b0, re_s2[LOW_W-1:0]})) * (LOW_W + K_W)'(KINV);
    im_low_s3  <= (LOW_W + K_W)'(signed'({1'b0, im_s2[LOW_W-1:0]})) * (LOW_W + K_W)'(KINV);
  end

  // Stage 4: join the partial products with the rounding half
  always_ff @(posedge clk) begin
    re_s4 <= (SCALED_W'(re_high_s3) <<< LOW_W) + SCALED_W'(re_low_s3) + HALF;
    im_s4 <= (SCALED_W'(im_high_s3) <<< LOW_W) + SCALED_W'(im_low_s3) + HALF;
  end

  // Stage 5: round and clamp to the output width
  assign re_round = re_s4[SCALED_W-1:OUT_SHIFT];
  assign im_round = im_s4[SCALED_W-1:OUT_SHIFT];

  always_ff @(posedge clk) begin
    out_i <= (re_round > OUT_MAX) ? IQ_W'(OUT_MAX) :
             (re_round < OUT_MIN) ? IQ_W'(OUT_MIN) : IQ_W'(re_round);
    out_q <= (im_round > OUT_MAX) ? IQ_W'(OUT_MAX) :
             (im_round < OUT_MIN) ? IQ_W'(OUT_MIN) : IQ_W'(im_round);
  end

  assign out_valid = valid_q[STAGES-1];
  assign out_side  = side_q[STAGES-1];

endmodule
