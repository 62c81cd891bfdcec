// Eigenvalue order and source count

module sdw_order
  import sdw_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       sched_all_abort,
    input  logic                       jac_order_valid,
    output logic                       order_jac_ready,
    input  sdw_eig_beat_t              jac_order_beat,
    input  sdw_job_desc_t [N_JOBS-1:0] sched_all_desc,
    output logic                       order_search_valid,
    input  logic                       search_order_ready,
    output sdw_subspace_t              order_search_sub
);

  localparam int unsigned LAM_W = EIGVAL_W - 1;
  localparam int unsigned NEFF_W = ELEM_W + 1;
  localparam int unsigned GAIN_W = 24;
  localparam int unsigned VEC_PROD_W = EIGVEC_W + GAIN_W + 1;
  localparam int unsigned VEC_SHIFT = 29;
  localparam int unsigned BEAT_W = ELEM_W;
  localparam int signed SUB_MAX = 2 ** (SUBVEC_W - 1) - 1;
  localparam int signed SUB_MIN = -(2 ** (SUBVEC_W - 1));
  localparam int unsigned SMOOTH_RANK = 8;
  // Two multipliers scale the 48 entries in 24 cycles, which ends well before
  // the source count, so the payload leaves in the same cycle as with sixteen
  localparam int unsigned VEC_LANES = 2;
  localparam int unsigned GROUPS = N_ELEM / VEC_LANES;
  localparam int unsigned GROUP_W = $clog2(GROUPS);
  localparam int unsigned LANE_W = $clog2(VEC_LANES);

  // round(2^23 / G(s)) for sweep counts 4 to 8
  localparam logic [GAIN_W-1:0] INV_GAIN[SWEEP_MAX-SWEEP_MIN+1] = '{
      24'h7127E8,
      24'h5C43CF,
      24'h4B3B16,
      24'h7AAEE5,
      24'h640882
  };

  typedef enum logic [1:0] {
    S_COLLECT = 2'd0,
    S_COUNT   = 2'd1,
    S_PUSH    = 2'd2
  } state_e;

  state_e                                       state_q;
  logic                                         awake_q;
  logic                                         take;
  logic          [    BEAT_W-1:0]               beat_q;
  logic                                         job_end;

  sdw_job_tag_t                                 tag_q;
  logic          [   COUNT_W-1:0]               count_q;
  logic          [   SWEEP_W-1:0]               sweeps_q;
  logic          [   SCALE_W-1:0]               scale_q;
  logic          [   SCALE_W-1:0]               spread_q;
  logic                                         smooth_q;
  logic                                         mode_threshold_q;
  logic          [    LOG2_W-1:0]               threshold_q;
  logic          [    LOG2_W-1:0]               spread_gain_q;

  logic          [     LAM_W-1:0]               lam_new;
  logic          [     LAM_W-1:0]               lam_q            [   N_ELEM];
  logic          [    N_ELEM-1:0]               lam_valid_q;
  logic          [    N_ELEM-1:0]               keeps;
  logic          [    N_ELEM-1:0][EIGVEC_W-1:0] top_vec_q        [  MAX_SRC];

  logic          [    NEFF_W-1:0]               n_eff;
  logic          [     SRC_W-1:0]               k_max;
  logic          [   COUNT_W-1:0]               count_code;
  logic                                         count_done;
  logic          [     SRC_W-1:0]               count_n_src;
  sdw_quality_t                                 count_quality;

  logic                                         scale_run_q;
  logic          [     SRC_W-1:0]               scale_src_q;
  logic          [   GROUP_W-1:0]               scale_group_q;
  logic                                         prod_valid_q;
  logic          [     SRC_W-1:0]               prod_src_q;
  logic          [   GROUP_W-1:0]               prod_group_q;
  logic          [    GAIN_W-1:0]               inv_gain_q;
  logic signed   [VEC_PROD_W-1:0]               vec_prod_q       [VEC_LANES];
  logic          [  SUBVEC_W-1:0]               vec_scaled_q     [  MAX_SRC] [N_ELEM];
  logic          [  SUBVEC_W-1:0]               lane_vec         [  MAX_SRC] [N_ELEM];

  sdw_subspace_t                                payload_q;
  logic                                         push_valid_q;
  logic                                         push_ready;
  logic          [           1:0]               out_count;

  // Hold the input off in the first cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awake_q <= 1'b0;
    end else begin
      awake_q <= 1'b1;
    end
  end

  // Accept sixteen beats a job
  assign order_jac_ready = awake_q && (state_q == S_COLLECT) && !sched_all_abort;
  assign take = jac_order_valid && order_jac_ready;
  assign job_end = take && (beat_q == BEAT_W'(N_ELEM - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= S_COLLECT;
      beat_q       <= '0;
      push_valid_q <= 1'b0;
    end else if (sched_all_abort) begin
      state_q      <= S_COLLECT;
      beat_q       <= '0;
      push_valid_q <= 1'b0;
    end else begin
      unique case (state_q)
        S_COLLECT: begin
          if (take) begin
            beat_q <= beat_q + 1'b1;
          end
          if (job_end) begin
            state_q <= S_COUNT;
          end
        end
        S_COUNT: begin
          if (count_done) begin
            state_q      <= S_PUSH;
            push_valid_q <= 1'b1;
          end
        end
        S_PUSH: begin
          if (push_ready) begin
            state_q      <= S_COLLECT;
            push_valid_q <= 1'b0;
          end
        end
        default: begin
          state_q <= S_COLLECT;
        end
      endcase
    end
  end

  // Capture the job fields with the first beat
  always_ff @(posedge clk) begin
    if (take && beat_q == '0) begin
      tag_q            <= jac_order_beat.tag;
      count_q          <= jac_order_beat.count;
      sweeps_q         <= jac_order_beat.sweeps;
      scale_q          <= jac_order_beat.scale;
      spread_q         <= jac_order_beat.spread;
      smooth_q         <= jac_order_beat.smooth;
      mode_threshold_q <= sched_all_desc[jac_order_beat.tag.slot].param.src_threshold;
      threshold_q      <= sched_all_desc[jac_order_beat.tag.slot].param.threshold;
      spread_gain_q    <= sched_all_desc[jac_order_beat.tag.slot].param.spread_gain;
    end
  end

  // Clamp the eigenvalue to one LSB
  assign lam_new = ($signed(jac_order_beat.eigval) < 1) ? LAM_W'(1) : LAM_W'(jac_order_beat.eigval);

  // Insert into the descending list, after equal values
  always_comb begin
    for (int i = 0; i < N_ELEM; i++) begin
      keeps[i] = lam_valid_q[i] && (lam_q[i] >= lam_new);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lam_valid_q <= '0;
    end else if (sched_all_abort || job_end) begin
      lam_valid_q <= '0;
    end else if (take) begin
      lam_valid_q <= {lam_valid_q[N_ELEM-2:0], 1'b1};
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      for (int i = 0; i < N_ELEM; i++) begin
        if (!keeps[i]) begin
          lam_q[i] <= (i == 0 || keeps[i-1]) ? lam_new : lam_q[i-1];
        end
      end
      for (int d = 0; d < MAX_SRC; d++) begin
        if (!keeps[d]) begin
          top_vec_q[d] <= (d == 0 || keeps[d-1]) ? jac_order_beat.vec : top_vec_q[d-1];
        end
      end
    end
  end

  // Count the sources
  always_comb begin
    if (count_q[COUNT_W-1:COUNT_FRAC] == '0) begin
      n_eff = NEFF_W'(2);
    end else if (count_q[COUNT_W-1:COUNT_FRAC] >= (COUNT_W - COUNT_FRAC)'(N_ELEM / 2)) begin
      n_eff = NEFF_W'(N_ELEM);
    end else begin
      n_eff = NEFF_W'({count_q[COUNT_W-1:COUNT_FRAC], 1'b0});
    end

    // Take the 9x9 size in smoothing mode, 8 below two snapshots
    if (smooth_q) begin
      n_eff = (count_q[COUNT_W-1:COUNT_FRAC+1] == '0) ? NEFF_W'(SMOOTH_RANK) : NEFF_W'(SUB_N);
    end
    k_max = (n_eff > NEFF_W'(MAX_SRC)) ? SRC_W'(MAX_SRC) : SRC_W'(n_eff - 1'b1);
    count_code = (count_q == '0) ? COUNT_W'(1) : count_q;
  end

  sdw_order_count u_count (
      .clk           (clk),
      .rst_n         (rst_n),
      .clr           (sched_all_abort),
      .start         (job_end),
      .lam           (lam_q),
      .n_eff         (n_eff),
      .k_max         (k_max),
      .count_code    (count_code),
      .smooth        (smooth_q),
      .mode_threshold(mode_threshold_q),
      .threshold     (threshold_q),
      .spread        (spread_q),
      .spread_gain   (spread_gain_q),
      .done          (count_done),
      .n_src         (count_n_src),
      .quality       (count_quality)
  );

  // Step through the entries, two a cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_run_q   <= 1'b0;
      scale_src_q   <= '0;
      scale_group_q <= '0;
      prod_valid_q  <= 1'b0;
    end else if (sched_all_abort) begin
      scale_run_q   <= 1'b0;
      scale_src_q   <= '0;
      scale_group_q <= '0;
      prod_valid_q  <= 1'b0;
    end else begin
      prod_valid_q <= scale_run_q;
      if (job_end) begin
        scale_run_q   <= 1'b1;
        scale_src_q   <= '0;
        scale_group_q <= '0;
      end else if (scale_run_q) begin
        scale_group_q <= scale_group_q + 1'b1;
        if (scale_group_q == GROUP_W'(GROUPS - 1)) begin
          scale_src_q <= scale_src_q + 1'b1;
          if (scale_src_q == SRC_W'(MAX_SRC - 1)) begin
            scale_run_q <= 1'b0;
          end
        end
      end
    end
  end

  // Pick the gain of the sweep count
  always_ff @(posedge clk) begin
    if (job_end) begin
      if (sweeps_q <= SWEEP_W'(SWEEP_MIN)) begin
        inv_gain_q <= INV_GAIN[0];
      end else if (sweeps_q >= SWEEP_W'(SWEEP_MAX)) begin
        inv_gain_q <= INV_GAIN[SWEEP_MAX-SWEEP_MIN];
      end else begin
        inv_gain_q <= INV_GAIN[3'(sweeps_q-SWEEP_W'(SWEEP_MIN))];
      end
    end
  end

  // Multiply
  always_ff @(posedge clk) begin
    if (scale_run_q) begin
      prod_src_q   <= scale_src_q;
      prod_group_q <= scale_group_q;
      for (int l = 0; l < VEC_LANES; l++) begin
        vec_prod_q[l] <= $signed(top_vec_q[scale_src_q][{scale_group_q, LANE_W'(l)}]) *
            $signed({1'b0, inv_gain_q});
      end
    end
  end

  // Round and saturate
  always_ff @(posedge clk) begin
    if (prod_valid_q) begin
      for (int l = 0; l < VEC_LANES; l++) begin
        logic signed [VEC_PROD_W-1:0] rounded;
        rounded = (vec_prod_q[l] + VEC_PROD_W'(1 << (VEC_SHIFT - 1))) >>> VEC_SHIFT;
        if (rounded > VEC_PROD_W'(SUB_MAX)) begin
          vec_scaled_q[prod_src_q][{prod_group_q, LANE_W'(l)}] <= SUBVEC_W'(SUB_MAX);
        end else if (rounded < VEC_PROD_W'(SUB_MIN)) begin
          vec_scaled_q[prod_src_q][{prod_group_q, LANE_W'(l)}] <= SUBVEC_W'(SUB_MIN);
        end else begin
          vec_scaled_q[prod_src_q][{prod_group_q, LANE_W'(l)}] <= SUBVEC_W'(rounded);
        end
      end
    end
  end

  // Move subarray entries 5 to 8 to steering lanes 8 to 11 in smoothing mode
  always_comb begin
    for (int d = 0; d < MAX_SRC; d++) begin
      for (int k = 0; k < N_ELEM; k++) begin
        if (!smooth_q) begin
          lane_vec[d][k] = vec_scaled_q[d][k];
        end else if (k <= SUB_CENTRE) begin
          lane_vec[d][k] = vec_scaled_q[d][k];
        end else if (k >= N_HALF && k < N_HALF + SUB_HALF) begin
          lane_vec[d][k] = vec_scaled_q[d][k-N_HALF+SUB_CENTRE+1];
        end else begin
          lane_vec[d][k] = '0;
        end
      end
    end
  end

  // Build the payload
  always_ff @(posedge clk) begin
    if (state_q == S_COUNT && count_done) begin
      payload_q.tag     <= tag_q;
      payload_q.n_src   <= count_n_src;
      payload_q.smooth  <= smooth_q;
      payload_q.scale   <= scale_q;
      payload_q.quality <= count_quality;
      for (int d = 0; d < MAX_SRC; d++) begin
        for (int k = 0; k < N_ELEM; k++) begin
          payload_q.vec[d][k] <= (SRC_W'(d) < count_n_src) ? lane_vec[d][k] : '0;
        end
      end
    end
  end

  // Buffer two payloads for search
  sdw_fifo #(
      .T    (sdw_subspace_t),
      .DEPTH(2)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (sched_all_abort),
      .in_valid (push_valid_q),
      .in_ready (push_ready),
      .in_data  (payload_q),
      .out_valid(order_search_valid),
      .out_ready(search_order_ready),
      .out_data (order_search_sub),
      .count    (out_count)
  );

endmodule
