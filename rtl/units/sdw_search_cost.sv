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

  localparam int unsigned PROD_W = SUBVEC_W + STEER_W;
  localparam int unsigned SUM2_W = PROD_W + 1;
  localparam int unsigned SUM4_W = PROD_W + 2;
  localparam int unsigned SUM8_W = PROD_W + 3;
  localparam int unsigned PQ_SHIFT = 9;
  localparam int unsigned PQ_W = 27;
  localparam int unsigned PM_W = PQ_W + 1;
  localparam int unsigned PART_SHIFT = 14;
  localparam int unsigned HIGH_W = PM_W - PART_SHIFT;
  localparam int unsigned SQ_W = 2 * PM_W;
  localparam int unsigned SQ_SUM_W = SQ_W + 2;
  localparam int unsigned NSQ_W = 2 * STEER_W - 2;
  localparam int unsigned NORM_W = NSQ_W + 4;
  localparam int unsigned NORM_SHIFT = 14;
  localparam int unsigned DIFF_W = SQ_SUM_W + 1;
  localparam int unsigned COST_SHIFT = 22;
  localparam int unsigned STAGES = 9;

  // Stage numbers
  localparam int unsigned ST_PROD = 0;
  localparam int unsigned ST_SUM2 = 1;
  localparam int unsigned ST_SUM4 = 2;
  localparam int unsigned ST_PQ = 3;
  localparam int unsigned ST_PM = 4;
  localparam int unsigned ST_PART = 5;
  localparam int unsigned ST_SQ = 6;
  localparam int unsigned ST_SQ_SUM = 7;

  logic           [         STAGES-1:0] valid_q;
  sdw_steer_req_t                       point_q  [           STAGES];
  logic signed    [         PROD_W-1:0] prod_p_q [          MAX_SRC] [  N_HALF];
  logic signed    [         PROD_W-1:0] prod_q_q [          MAX_SRC] [  N_HALF];
  logic signed    [         SUM2_W-1:0] sum2_p_q [          MAX_SRC] [N_HALF/2];
  logic signed    [         SUM2_W-1:0] sum2_q_q [          MAX_SRC] [N_HALF/2];
  logic signed    [         SUM4_W-1:0] sum4_p_q [          MAX_SRC] [N_HALF/4];
  logic signed    [         SUM4_W-1:0] sum4_q_q [          MAX_SRC] [N_HALF/4];
  logic signed    [           PQ_W-1:0] p_q      [          MAX_SRC];
  logic signed    [           PQ_W-1:0] q_q      [          MAX_SRC];
  logic signed    [           PM_W-1:0] pm_q     [          MAX_SRC] [       2];
  logic           [       2*HIGH_W-1:0] part_hh_q[          MAX_SRC] [       2];
  logic signed    [HIGH_W+PART_SHIFT:0] part_hl_q[          MAX_SRC] [       2];
  logic           [   2*PART_SHIFT-1:0] part_ll_q[          MAX_SRC] [       2];
  logic           [           SQ_W-1:0] sq_q     [          MAX_SRC] [       2];
  logic           [       SQ_SUM_W-1:0] sq_sum_q [                2];
  logic           [          NSQ_W-1:0] norm_sq_q[       2 * N_HALF];
  logic           [         NORM_W-1:0] norm8_q  [           N_HALF];
  logic           [         NORM_W-1:0] norm4_q  [         N_HALF/2];
  logic           [         NORM_W-1:0] norm2_q  [         N_HALF/4];
  logic           [         NORM_W-1:0] norm_q   [ST_SQ_SUM-ST_PM+1];
  logic signed    [         DIFF_W-1:0] diff     [                2];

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

  // Multiply subspace entries by cos psi and sin psi, and square the steering values
  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int d = 0; d < MAX_SRC; d++) begin
        for (int k = 0; k < N_HALF; k++) begin
          prod_p_q[d][k] <= $signed(sub_vec[d][k]) * $signed(in_vec.cos_psi[k]);
          prod_q_q[d][k] <= $signed(sub_vec[d][k+N_HALF]) * $signed(in_vec.sin_psi[k]);
        end
      end
      for (int k = 0; k < N_HALF; k++) begin
        norm_sq_q[k]        <= NSQ_W'($signed(in_vec.cos_psi[k]) * $signed(in_vec.cos_psi[k]));
        norm_sq_q[k+N_HALF] <= NSQ_W'($signed(in_vec.sin_psi[k]) * $signed(in_vec.sin_psi[k]));
      end
    end
  end

  // Add in pairs
  always_ff @(posedge clk) begin
    if (valid_q[ST_PROD]) begin
      for (int d = 0; d < MAX_SRC; d++) begin
        for (int k = 0; k < N_HALF / 2; k++) begin
          sum2_p_q[d][k] <= SUM2_W'(prod_p_q[d][2*k]) + SUM2_W'(prod_p_q[d][2*k+1]);
          sum2_q_q[d][k] <= SUM2_W'(prod_q_q[d][2*k]) + SUM2_W'(prod_q_q[d][2*k+1]);
        end
      end
      for (int k = 0; k < N_HALF; k++) begin
        norm8_q[k] <= NORM_W'(norm_sq_q[2*k]) + NORM_W'(norm_sq_q[2*k+1]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[ST_SUM2]) begin
      for (int d = 0; d < MAX_SRC; d++) begin
        for (int k = 0; k < N_HALF / 4; k++) begin
          sum4_p_q[d][k] <= SUM4_W'(sum2_p_q[d][2*k]) + SUM4_W'(sum2_p_q[d][2*k+1]);
          sum4_q_q[d][k] <= SUM4_W'(sum2_q_q[d][2*k]) + SUM4_W'(sum2_q_q[d][2*k+1]);
        end
      end
      for (int k = 0; k < N_HALF / 2; k++) begin
        norm4_q[k] <= norm8_q[2*k] + norm8_q[2*k+1];
      end
    end
  end

  // Finish the dot products and round p and q
  always_ff @(posedge clk) begin
    if (valid_q[ST_SUM4]) begin
      for (int d = 0; d < MAX_SRC; d++) begin
        p_q[d] <= PQ_W'((SUM8_W'(sum4_p_q[d][0]) + SUM8_W'(sum4_p_q[d][1]) +
                         SUM8_W'(1 << (PQ_SHIFT - 1))) >>> PQ_SHIFT);
        q_q[d] <= PQ_W'((SUM8_W'(sum4_q_q[d][0]) + SUM8_W'(sum4_q_q[d][1]) +
                         SUM8_W'(1 << (PQ_SHIFT - 1))) >>> PQ_SHIFT);
      end
      for (int k = 0; k < N_HALF / 4; k++) begin
        norm2_q[k] <= norm4_q[2*k] + norm4_q[2*k+1];
      end
    end
  end

  // Form p + q and p - q
  always_ff @(posedge clk) begin
    if (valid_q[ST_PQ]) begin
      for (int d = 0; d < MAX_SRC; d++) begin
        pm_q[d][0] <= PM_W'(p_q[d]) + PM_W'(q_q[d]);
        pm_q[d][1] <= PM_W'(p_q[d]) - PM_W'(q_q[d]);
      end
      norm_q[0] <= norm2_q[0] + norm2_q[1];
    end
  end

  // Square in two steps, high and low halves first
  always_ff @(posedge clk) begin
    if (valid_q[ST_PM]) begin
      for (int d = 0; d < MAX_SRC; d++) begin
        for (int m = 0; m < 2; m++) begin
          logic signed [HIGH_W-1:0] pm_high;
          logic [PART_SHIFT-1:0] pm_low;
          pm_high = HIGH_W'(pm_q[d][m] >>> PART_SHIFT);
          pm_low  = pm_q[d][m][PART_SHIFT-1:0];
          part_hh_q[d][m] <= (2 * HIGH_W)'(pm_high * pm_high);
          part_hl_q[d][m] <= pm_high * $signed({1'b0, pm_low});
          part_ll_q[d][m] <= (2 * PART_SHIFT)'(pm_low) * (2 * PART_SHIFT)'(pm_low);
        end
      end
      norm_q[1] <= norm_q[0];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[ST_PART]) begin
      for (int d = 0; d < MAX_SRC; d++) begin
        for (int m = 0; m < 2; m++) begin
          sq_q[d][m] <= SQ_W'({part_hh_q[d][m], (2 * PART_SHIFT)'(0)} +
                              (SQ_W'(part_hl_q[d][m]) <<< (PART_SHIFT + 1)) +
                              SQ_W'(part_ll_q[d][m]));
        end
      end
      norm_q[2] <= norm_q[1];
    end
  end

  // Sum the squares over sources
  always_ff @(posedge clk) begin
    if (valid_q[ST_SQ]) begin
      for (int m = 0; m < 2; m++) begin
        sq_sum_q[m] <= SQ_SUM_W'(sq_q[0][m]) + SQ_SUM_W'(sq_q[1][m]) + SQ_SUM_W'(sq_q[2][m]);
      end
      norm_q[3] <= norm_q[2];
    end
  end

  // Subtract from the norm of the steering vector
  always_comb begin
    for (int m = 0; m < 2; m++) begin
      diff[m] = (DIFF_W'(norm_q[3]) <<< NORM_SHIFT) - DIFF_W'(sq_sum_q[m]);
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
