// Subspace cost of one steering vector

module sdw_search_cost
  import sdw_pkg::*;
(
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    input  logic                                                   clr,
    input  logic           [MAX_SRC-1:0][N_ELEM-1:0][SUBVEC_W-1:0] sub_vec,
    input  logic                                                   in_valid,
    input  sdw_steer_vec_t                                         in_vec,
    output logic                                                   out_valid,
    output sdw_steer_req_t                                         out_point,
    output logic signed    [ COST_W-1:0]                           out_cost_plus,
    output logic signed    [ COST_W-1:0]                           out_cost_minus
);

  localparam int unsigned PQ_W = 27;
  localparam int unsigned PM_W = PQ_W + 1;
  localparam int unsigned SQ_W = 2 * PM_W;
  localparam int unsigned SQ_SUM_W = SQ_W + 2;
  localparam int unsigned NORM_W = 2 * STEER_W + 2;
  localparam int unsigned NORM_SHIFT = 14;
  localparam int unsigned DIFF_W = SQ_SUM_W + 1;
  localparam int unsigned COST_SHIFT = 22;
  localparam int unsigned STAGES = 9;
  localparam int unsigned NORM_DELAY = 3;

  // Stage numbers
  localparam int unsigned ST_PROD = 0;
  localparam int unsigned ST_PQ = 3;
  localparam int unsigned ST_PM = 4;
  localparam int unsigned ST_PART = 5;
  localparam int unsigned ST_SQ = 6;
  localparam int unsigned ST_SQ_SUM = 7;

  // Halves of a projection
  localparam int unsigned TERM_P = 0;
  localparam int unsigned TERM_Q = 1;

  logic           [    STAGES-1:0]                         valid_q;
  logic           [           4:0]                         front_en;
  sdw_steer_req_t [    STAGES-1:0]                         point_q;
  logic           [   MAX_SRC-1:0][         1:0][PQ_W-1:0] pq;
  logic           [   MAX_SRC-1:0][         1:0][PM_W-1:0] pm_q;
  logic           [   MAX_SRC-1:0][         1:0][SQ_W-1:0] square;
  logic           [           1:0][SQ_SUM_W-1:0]           sq_sum_q;
  logic           [    NORM_W-1:0]                         norm;
  logic           [NORM_DELAY-1:0][  NORM_W-1:0]           norm_q;
  logic signed    [    DIFF_W-1:0]                         diff     [2];

  // Advance the valid chain
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (clr) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], in_valid};
    end
  end

  assign front_en = {valid_q[ST_PQ:ST_PROD], in_valid};

  // Carry the point beside the data
  always_ff @(posedge clk) begin
    if (in_valid) begin
      point_q[0] <= in_vec.point;
    end
    for (int s = 1; s < STAGES; s++) begin
      if (valid_q[s-1]) begin
        point_q[s] <= point_q[s-1];
      end
    end
  end

  // Project on every source, cos half and sin half
  for (genvar d = 0; d < MAX_SRC; d++) begin : g_source
    sdw_search_dot u_dot_p (
        .clk     (clk),
        .stage_en(front_en[3:0]),
        .entry   (sub_vec[d][N_HALF-1:0]),
        .steer   (in_vec.cos_psi),
        .dot_q   (pq[d][TERM_P])
    );

    sdw_search_dot u_dot_q (
        .clk     (clk),
        .stage_en(front_en[3:0]),
        .entry   (sub_vec[d][N_ELEM-1:N_HALF]),
        .steer   (in_vec.sin_psi),
        .dot_q   (pq[d][TERM_Q])
    );

    // Square p + q and p - q
    for (genvar m = 0; m < 2; m++) begin : g_sign
      sdw_search_square #(
          .IN_W(PM_W)
      ) u_square (
          .clk     (clk),
          .stage_en(valid_q[ST_PART:ST_PM]),
          .value   (pm_q[d][m]),
          .square_q(square[d][m])
      );
    end
  end

  sdw_search_norm u_norm (
      .clk     (clk),
      .stage_en(front_en),
      .cos_psi (in_vec.cos_psi),
      .sin_psi (in_vec.sin_psi),
      .norm_q  (norm)
  );

  // Form p + q and p - q
  always_ff @(posedge clk) begin
    if (valid_q[ST_PQ]) begin
      for (int d = 0; d < MAX_SRC; d++) begin
        pm_q[d][0] <= PM_W'($signed(pq[d][TERM_P])) + PM_W'($signed(pq[d][TERM_Q]));
        pm_q[d][1] <= PM_W'($signed(pq[d][TERM_P])) - PM_W'($signed(pq[d][TERM_Q]));
      end
    end
  end

  // Delay the norm to the squares
  always_ff @(posedge clk) begin
    if (valid_q[ST_PM]) begin
      norm_q[0] <= norm;
    end
    for (int s = 1; s < NORM_DELAY; s++) begin
      if (valid_q[ST_PM+s]) begin
        norm_q[s] <= norm_q[s-1];
      end
    end
  end

  // Sum the squares over sources
  always_ff @(posedge clk) begin
    if (valid_q[ST_SQ]) begin
      for (int m = 0; m < 2; m++) begin
        sq_sum_q[m] <= SQ_SUM_W'(square[0][m]) + SQ_SUM_W'(square[1][m]) + SQ_SUM_W'(square[2][m]);
      end
    end
  end

  // Subtract from the norm of the steering vector
  always_comb begin
    for (int m = 0; m < 2; m++) begin
      diff[m] = (DIFF_W'(norm_q[NORM_DELAY-1]) <<< NORM_SHIFT) - DIFF_W'(sq_sum_q[m]);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[ST_SQ_SUM]) begin
      out_cost_plus  <= COST_W'(diff[0] >>> COST_SHIFT);
      out_cost_minus <= COST_W'(diff[1] >>> COST_SHIFT);
    end
  end

  assign out_valid = valid_q[STAGES-1];
  assign out_point = point_q[STAGES-1];

endmodule
