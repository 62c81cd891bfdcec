// Source count by MDL or threshold, and quality metrics

module sdw_order_count
  import sdw_pkg::*;
#(
    localparam int unsigned LAM_W  = EIGVAL_W - 1,
    localparam int unsigned NEFF_W = ELEM_W + 1
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       clr,
    input  logic                       start,
    input  logic         [  LAM_W-1:0] lam           [N_ELEM],
    input  logic         [ NEFF_W-1:0] n_eff,
    input  logic         [  SRC_W-1:0] k_max,
    input  logic         [COUNT_W-1:0] count_code,
    input  logic                       smooth,
    input  logic                       mode_threshold,
    input  logic         [ LOG2_W-1:0] threshold,
    input  logic         [SCALE_W-1:0] spread,
    input  logic         [ LOG2_W-1:0] spread_gain,
    output logic                       done,
    output logic         [  SRC_W-1:0] n_src,
    output sdw_quality_t               quality
);

  localparam int unsigned SUM_W = LAM_W + ELEM_W + 1;
  localparam int unsigned LOG_W = 18;
  localparam int unsigned LOG_FRAC = 12;
  localparam int unsigned TAG_W = 5;
  localparam int unsigned KS = MAX_SRC + 1;
  localparam int unsigned FEEDS = N_ELEM + KS + 2;
  localparam int unsigned TAG_SUM0 = N_ELEM;
  localparam int unsigned TAG_SPREAD = N_ELEM + KS;
  localparam int unsigned TAG_COUNT = N_ELEM + KS + 1;
  localparam int unsigned SL_W = 22;
  localparam int unsigned LSN_W = LOG_W + NEFF_W;
  localparam int unsigned PEN_K_W = 7;
  localparam int unsigned PEN_W = LOG_W + PEN_K_W + 1;
  localparam int unsigned A_W = 25;
  localparam int unsigned MDL_W = 44;
  localparam int unsigned PEN_SHIFT = 7;
  localparam int unsigned SAMPLE_LOG2 = 1;
  localparam int unsigned SMOOTH_SAMPLE_LOG2 = 3;
  localparam int unsigned LOG_T_OFFSET = (COUNT_FRAC - SAMPLE_LOG2) << LOG_FRAC;
  localparam int unsigned SMOOTH_LOG_T_OFFSET = (COUNT_FRAC - SMOOTH_SAMPLE_LOG2) << LOG_FRAC;
  localparam int unsigned Q_SHIFT = 4;
  localparam int unsigned MARGIN_SHIFT = 12;
  localparam int unsigned PHASES = 14;
  localparam int unsigned FLOOR_W = LOG_W + 4;
  localparam int unsigned CAP_W = SRC_W + 1;
  // 2^12 of the floor folded into the constant of the spread term
  localparam int unsigned SPREAD_OFFSET = (28 - 1) << LOG_FRAC;
  localparam int unsigned FLOOR_STEP = 1 << LOG_FRAC;

  // Phase numbers after the last log2 result. The four MDL terms share one
  // lane, so term k passes stage PH_PROD to PH_MDL k phases after term 0.
  localparam int unsigned PH_PREP = 0;
  localparam int unsigned PH_PROD = 1;
  localparam int unsigned PH_A = 2;
  localparam int unsigned PH_T = 3;
  localparam int unsigned PH_MDL = 4;
  localparam int unsigned PH_DECIDE = PH_MDL + KS;
  localparam int unsigned PH_LIMIT = PH_DECIDE + 1;
  localparam int unsigned PH_PICK = PH_DECIDE + 2;
  localparam int unsigned PH_PAIR = PH_DECIDE + 3;
  localparam int unsigned PH_MIN = PH_DECIDE + 4;
  localparam int unsigned PH_ROUND = PH_DECIDE + 5;

  // round(2^12 log2 n) and round(2^12 n log2 n), n = 1 to 16
  localparam logic [LOG_W-1:0] LOG_N[N_ELEM] = '{
      18'd0,
      18'd4096,
      18'd6492,
      18'd8192,
      18'd9511,
      18'd10588,
      18'd11499,
      18'd12288,
      18'd12984,
      18'd13607,
      18'd14170,
      18'd14684,
      18'd15157,
      18'd15595,
      18'd16003,
      18'd16384
  };

  localparam logic [LOG_W+1:0] N_LOG_N[N_ELEM] = '{
      20'd0,
      20'd8192,
      20'd19476,
      20'd32768,
      20'd47553,
      20'd63528,
      20'd80492,
      20'd98304,
      20'd116856,
      20'd136066,
      20'd155868,
      20'd176208,
      20'd197041,
      20'd218329,
      20'd240039,
      20'd262144
  };

  typedef logic signed [MDL_W-1:0] mdl_t;

  logic                       feeding_q;
  logic         [  TAG_W-1:0] feed_q;
  logic         [  SUM_W-1:0] sum_all_q;
  logic         [  SUM_W-1:0] sum_tail_q;
  logic         [  SUM_W-1:0] log_in;
  logic                       log_valid;
  logic         [  LOG_W-1:0] log_out;
  logic         [  TAG_W-1:0] log_tag;
  logic         [  TAG_W-1:0] logs_seen_q;
  logic                       logs_done;

  logic         [  LOG_W-1:0] lam_log_q     [     KS];
  logic         [   SL_W-1:0] lam_log_sum_q;
  logic         [  LOG_W-1:0] sum_log_q     [     KS];
  logic         [  LOG_W-1:0] count_log_q;
  logic         [ PHASES-1:0] phase_q;

  logic         [   SL_W-1:0] tail_log_q    [     KS];
  logic signed  [  LOG_W+1:0] mean_log_q    [     KS];
  logic signed  [    LOG_W:0] log_t_q;
  logic                       signal_q      [MAX_SRC];
  logic         [ NEFF_W-1:0] size_q        [     KS];
  logic         [PEN_K_W-1:0] pen_k_q       [     KS];
  logic         [  SRC_W-1:0] prod_lane;
  logic         [  SRC_W-1:0] mdl_lane;
  logic         [  LSN_W-1:0] lsn_q;
  logic signed  [  PEN_W-1:0] pen_q;
  logic         [   SL_W-1:0] tail_log_s2_q;
  logic         [  LOG_W+1:0] nln_q;
  logic signed  [    A_W-1:0] a_q;
  logic signed  [  PEN_W-1:0] pen_s3_q;
  mdl_t                       prod_t_q;
  logic signed  [  PEN_W-1:0] pen_s4_q;
  mdl_t                       mdl_q         [     KS];
  logic         [  SRC_W-1:0] d_q;
  mdl_t                       diff_q        [     KS];
  logic                       diff_valid_q  [     KS];
  mdl_t                       pair_q        [      2];
  logic                       pair_valid_q  [      2];
  mdl_t                       margin_q;
  logic signed  [  LOG_W+1:0] lnext_q;
  logic signed  [  LOG_W+1:0] noise_q;
  sdw_quality_t               quality_q;
  logic                       done_q;

  logic                       spread_on;
  logic signed  [FLOOR_W-1:0] spread_bias_q;
  logic signed  [FLOOR_W-1:0] spread_term_q;
  logic         [    LOG_W:0] last_floor_q;
  logic signed  [FLOOR_W-1:0] head_floor_q;
  logic signed  [FLOOR_W-1:0] floor_q;
  logic         [MAX_SRC-1:0] above_q;
  logic         [  CAP_W-1:0] cap_q;
  logic         [  SRC_W-1:0] n_src_q;

  // Number the MDL term in a stage window
  function automatic logic [SRC_W-1:0] lane_of(input logic [KS-1:0] window);
    logic [SRC_W-1:0] lane;
    lane = '0;
    for (int k = 0; k < KS; k++) begin
      if (window[k]) begin
        lane = SRC_W'(k);
      end
    end
    return lane;
  endfunction

  // Round 12 fraction bits to 8
  function automatic logic [LOG2_W-1:0] to_quality(input logic signed [LOG_W+1:0] value);
    return LOG2_W'((value + (LOG_W + 2)'(1 << (Q_SHIFT - 1))) >>> Q_SHIFT);
  endfunction

  // Feed eigenvalues, tail sums, the spread and the count to log2
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feeding_q <= 1'b0;
      feed_q    <= '0;
    end else if (clr) begin
      feeding_q <= 1'b0;
      feed_q    <= '0;
    end else if (start) begin
      feeding_q <= 1'b1;
      feed_q    <= '0;
    end else if (feeding_q) begin
      feed_q <= feed_q + 1'b1;
      if (feed_q == TAG_W'(FEEDS - 1)) begin
        feeding_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      sum_all_q <= '0;
    end else if (feeding_q && feed_q < TAG_W'(N_ELEM) && feed_q < TAG_W'(n_eff)) begin
      sum_all_q <= sum_all_q + SUM_W'(lam[feed_q[ELEM_W-1:0]]);
    end
  end

  always_ff @(posedge clk) begin
    if (feeding_q && feed_q == TAG_W'(TAG_SUM0)) begin
      sum_tail_q <= sum_all_q - SUM_W'(lam[0]);
    end else if (feeding_q && feed_q > TAG_W'(TAG_SUM0) && feed_q < TAG_W'(TAG_SUM0 + MAX_SRC)) begin
      sum_tail_q <= sum_tail_q - SUM_W'(lam[ELEM_W'(feed_q-TAG_W'(TAG_SUM0))]);
    end
  end

  always_comb begin
    if (feed_q < TAG_W'(N_ELEM)) begin
      log_in = SUM_W'(lam[feed_q[ELEM_W-1:0]]);
    end else if (feed_q == TAG_W'(TAG_SUM0)) begin
      log_in = sum_all_q;
    end else if (feed_q == TAG_W'(TAG_SPREAD)) begin
      log_in = SUM_W'(spread);
    end else if (feed_q == TAG_W'(TAG_COUNT)) begin
      log_in = SUM_W'(count_code);
    end else begin
      log_in = sum_tail_q;
    end
  end

  sdw_order_log2 #(
      .IN_W (SUM_W),
      .TAG_W(TAG_W)
  ) u_log2 (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (clr),
      .in_valid (feeding_q),
      .in_value (log_in),
      .in_tag   (feed_q),
      .out_valid(log_valid),
      .out_log  (log_out),
      .out_tag  (log_tag)
  );

  // Collect the logs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      logs_seen_q <= '0;
    end else if (clr || start) begin
      logs_seen_q <= '0;
    end else if (log_valid) begin
      logs_seen_q <= logs_seen_q + 1'b1;
    end
  end

  assign logs_done = log_valid && (logs_seen_q == TAG_W'(FEEDS - 1));

  always_ff @(posedge clk) begin
    if (start) begin
      lam_log_sum_q <= '0;
    end else if (log_valid && log_tag < TAG_W'(N_ELEM) && log_tag < TAG_W'(n_eff)) begin
      lam_log_sum_q <= lam_log_sum_q + SL_W'(log_out);
    end
    if (log_valid && log_tag < TAG_W'(KS)) begin
      lam_log_q[log_tag[SRC_W-1:0]] <= log_out;
    end
    if (log_valid && log_tag >= TAG_W'(TAG_SUM0) && log_tag < TAG_W'(TAG_SPREAD)) begin
      sum_log_q[SRC_W'(log_tag-TAG_W'(TAG_SUM0))] <= log_out;
    end
    if (log_valid && log_tag == TAG_W'(TAG_COUNT)) begin
      count_log_q <= log_out;
    end
  end

  // Step through the fixed phases
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= '0;
    end else if (clr || start) begin
      phase_q <= '0;
    end else begin
      phase_q <= {phase_q[PHASES-2:0], logs_done};
    end
  end

  // Prepare tails, means and log2 T
  always_ff @(posedge clk) begin
    if (phase_q[PH_PREP]) begin
      for (int k = 0; k < KS; k++) begin
        logic [SL_W-1:0] head;
        head = '0;
        for (int i = 0; i < k; i++) begin
          head = head + SL_W'(lam_log_q[i]);
        end
        tail_log_q[k] <= lam_log_sum_q - head;
        size_q[k] <= n_eff - NEFF_W'(k);
        pen_k_q[k] <= PEN_K_W'(2 * k) * PEN_K_W'(n_eff) - PEN_K_W'(k * k);
        mean_log_q[k] <= (LOG_W + 2)'(sum_log_q[k]) - (LOG_W + 2)'(LOG_N[ELEM_W'(n_eff-NEFF_W'(k+1))]);
      end
      log_t_q <= (LOG_W + 1)'(count_log_q) -
          (LOG_W + 1)'(smooth ? SMOOTH_LOG_T_OFFSET : LOG_T_OFFSET);
    end
  end

  // Form n log2 S and the penalty, one term a cycle
  assign prod_lane = lane_of(phase_q[PH_PROD+:KS]);
  assign mdl_lane  = lane_of(phase_q[PH_MDL+:KS]);

  always_ff @(posedge clk) begin
    if (|phase_q[PH_PROD+:KS]) begin
      lsn_q <= LSN_W'(size_q[prod_lane]) * LSN_W'(sum_log_q[prod_lane]);
      pen_q <= $signed({1'b0, pen_k_q[prod_lane]}) * log_t_q;
      tail_log_s2_q <= tail_log_q[prod_lane];
      nln_q <= N_LOG_N[ELEM_W'(size_q[prod_lane]-NEFF_W'(1))];
    end
  end

  // Test each eigenvalue against the threshold
  always_ff @(posedge clk) begin
    if (phase_q[PH_PROD]) begin
      for (int j = 0; j < MAX_SRC; j++) begin
        logic signed [LOG_W+2:0] excess;
        excess = $signed((LOG_W + 3)'(lam_log_q[j])) - (LOG_W + 3)'(mean_log_q[j+1]) -
            $signed((LOG_W + 3)'({threshold, 4'b0}));
        signal_q[j] <= excess > 0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (|phase_q[PH_A+:KS]) begin
      a_q <= A_W'(lsn_q) - A_W'(tail_log_s2_q) - A_W'(nln_q);
      pen_s3_q <= pen_q;
    end
  end

  // Multiply by the count
  always_ff @(posedge clk) begin
    if (|phase_q[PH_T+:KS]) begin
      prod_t_q <= $signed({1'b0, count_code}) * a_q;
      pen_s4_q <= pen_s3_q;
    end
  end

  // Shift to the sample size and add the penalty
  // The sample factor of the mode is a shift in front of the adder rather
  // than a wider multiplier operand. The product stays 17 by 25 bits.
  always_ff @(posedge clk) begin
    if (|phase_q[PH_MDL+:KS]) begin
      mdl_t prod_shifted;
      prod_shifted = smooth ? (prod_t_q <<< SMOOTH_SAMPLE_LOG2) : (prod_t_q <<< SAMPLE_LOG2);
      mdl_q[mdl_lane] <= prod_shifted + (mdl_t'(pen_s4_q) <<< PEN_SHIFT);
    end
  end

  // Decide the count
  always_ff @(posedge clk) begin
    if (phase_q[PH_DECIDE]) begin
      logic [SRC_W-1:0] by_mdl;
      logic [SRC_W-1:0] by_threshold;
      by_mdl = '0;
      for (int k = 0; k < KS; k++) begin
        logic wins;
        wins = SRC_W'(k) <= k_max;
        for (int j = 0; j < KS; j++) begin
          if (SRC_W'(j) <= k_max && j < k) begin
            wins = wins && (mdl_q[k] < mdl_q[j]);
          end else if (SRC_W'(j) <= k_max && j > k) begin
            wins = wins && (mdl_q[k] <= mdl_q[j]);
          end
        end
        if (wins) begin
          by_mdl = SRC_W'(k);
        end
      end
      by_threshold = '0;
      for (int j = 0; j < MAX_SRC; j++) begin
        if (SRC_W'(j) < k_max && signal_q[j]) begin
          by_threshold = SRC_W'(j + 1);
        end
      end
      d_q <= mode_threshold ? by_threshold : by_mdl;
    end
  end

  // Form the spread term of the floor
  assign spread_on = spread != '0;

  always_ff @(posedge clk) begin
    if (start) begin
      spread_bias_q <= FLOOR_W'({spread_gain, 4'b0}) - FLOOR_W'(SPREAD_OFFSET);
    end
    if (log_valid && log_tag == TAG_W'(TAG_SPREAD)) begin
      spread_term_q <= FLOOR_W'({log_out, 1'b0}) + spread_bias_q;
    end
    if (log_valid && log_tag == TAG_W'(n_eff - 1'b1)) begin
      last_floor_q <= (LOG_W + 1)'(log_out) + (LOG_W + 1)'(FLOOR_STEP);
    end
  end

  // Take the larger floor
  always_ff @(posedge clk) begin
    if (phase_q[PH_PREP]) begin
      head_floor_q <= FLOOR_W'(lam_log_q[0]) + spread_term_q;
    end
    if (phase_q[PH_PROD]) begin
      floor_q <= (head_floor_q > $signed(FLOOR_W'(last_floor_q))) ? head_floor_q :
          $signed(FLOOR_W'(last_floor_q));
    end
  end

  // Count the eigenvalues above the floor
  always_ff @(posedge clk) begin
    if (phase_q[PH_A]) begin
      for (int j = 0; j < MAX_SRC; j++) begin
        above_q[j] <= (SRC_W'(j + 1) <= k_max) && ($signed(FLOOR_W'(lam_log_q[j+1])) > floor_q);
      end
    end
    if (phase_q[PH_T]) begin
      logic [CAP_W-1:0] cap;
      cap = CAP_W'(1);
      for (int j = 0; j < MAX_SRC; j++) begin
        cap = cap + CAP_W'(above_q[j]);
      end
      cap_q <= spread_on ? cap : CAP_W'(MAX_SRC);
    end
  end

  // Limit the count by the spread
  always_ff @(posedge clk) begin
    if (phase_q[PH_LIMIT]) begin
      n_src_q <= (cap_q < CAP_W'(d_q)) ? SRC_W'(cap_q) : d_q;
    end
  end

  // Pick the metrics of the reported count
  always_ff @(posedge clk) begin
    if (phase_q[PH_PICK]) begin
      for (int k = 0; k < KS; k++) begin
        diff_q[k] <= mdl_q[k] - mdl_q[n_src_q];
        diff_valid_q[k] <= (SRC_W'(k) != n_src_q) && (SRC_W'(k) <= k_max);
      end
      lnext_q <= (LOG_W + 2)'(lam_log_q[n_src_q]);
      noise_q <= mean_log_q[n_src_q];
    end
  end

  // Find the smallest other MDL
  always_ff @(posedge clk) begin
    if (phase_q[PH_PAIR]) begin
      for (int g = 0; g < 2; g++) begin
        if (!diff_valid_q[2*g] || (diff_valid_q[2*g+1] && diff_q[2*g+1] < diff_q[2*g])) begin
          pair_q[g] <= diff_q[2*g+1];
        end else begin
          pair_q[g] <= diff_q[2*g];
        end
        pair_valid_q[g] <= diff_valid_q[2*g] || diff_valid_q[2*g+1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (phase_q[PH_MIN]) begin
      if (!pair_valid_q[0] || (pair_valid_q[1] && pair_q[1] < pair_q[0])) begin
        margin_q <= pair_q[1];
      end else begin
        margin_q <= pair_q[0];
      end
    end
  end

  // Round the metrics
  always_ff @(posedge clk) begin
    if (phase_q[PH_ROUND]) begin
      mdl_t margin_round;
      margin_round = (margin_q + mdl_t'(1 << (MARGIN_SHIFT - 1))) >>> MARGIN_SHIFT;
      if (margin_round > mdl_t'(2 ** (LOG2_W - 1) - 1)) begin
        quality_q.mdl_margin <= LOG2_W'(2 ** (LOG2_W - 1) - 1);
      end else if (margin_round < -mdl_t'(2 ** (LOG2_W - 1))) begin
        quality_q.mdl_margin <= LOG2_W'(2 ** (LOG2_W - 1));
      end else begin
        quality_q.mdl_margin <= LOG2_W'(margin_round);
      end
      quality_q.log2_lmax  <= to_quality((LOG_W + 2)'(lam_log_q[0]));
      quality_q.log2_lnext <= to_quality(lnext_q);
      quality_q.log2_noise <= to_quality(noise_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else if (clr || start) begin
      done_q <= 1'b0;
    end else begin
      done_q <= phase_q[PH_ROUND];
    end
  end

  assign done    = done_q;
  assign n_src   = n_src_q;
  assign quality = quality_q;

endmodule
