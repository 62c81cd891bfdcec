// Steering vector generator

module sdw_steer
  import sdw_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  sdw_job_desc_t  [     N_JOBS-1:0] sched_all_desc,
    input  sdw_bank_tab_t  [    N_BANKS-1:0] cfg_all_tab,
    input  logic                             search_steer_load,
    input  sdw_steer_job_t                   search_steer_job,
    input  logic                             search_steer_clear,
    input  logic           [STEER_LANES-1:0] search_steer_valid,
    input  sdw_steer_req_t [STEER_LANES-1:0] search_steer_req,
    output logic           [STEER_LANES-1:0] steer_search_valid,
    output sdw_steer_vec_t [STEER_LANES-1:0] steer_search_vec
);

  localparam int unsigned TURN_W = 22;
  localparam int unsigned ANGLE_K = 4772186;
  localparam int unsigned ANGLE_K_W = 23;
  localparam int unsigned ANGLE_SHIFT = 12;
  localparam int unsigned ANGLE_PROD_W = AZ_W + ANGLE_K_W;
  localparam logic [ANGLE_PROD_W-1:0] ANGLE_ROUND = ANGLE_PROD_W'(1 << (ANGLE_SHIFT - 1));
  localparam int unsigned GAIN_W = 23;
  localparam int unsigned GAIN_SHIFT = 9;
  localparam int unsigned GAIN_PROD_W = POS_W + SCALE_W + 1;
  localparam int unsigned UV_W = 20;
  localparam int unsigned UV_SHIFT = 16;
  localparam int unsigned TRIG_PROD_W = 2 * STEER_W;
  localparam int unsigned PSI_PROD_W = GAIN_W + UV_W;
  localparam int unsigned PSI_SHIFT = 14;
  localparam int unsigned PSI_SUM_W = PSI_SHIFT + TURN_W;
  localparam int unsigned STAGES = 13;
  localparam int unsigned GAIN_LANES = 2;
  localparam int unsigned GAIN_ROUNDS = N_HALF / GAIN_LANES;
  localparam int unsigned ROUND_W = $clog2(GAIN_ROUNDS + 1);
  localparam logic signed [STEER_W-1:0] CENTRE_VALUE = STEER_W'(92682);

  // Stage numbers of the lane pipeline
  localparam int unsigned ST_REQ = 0;
  localparam int unsigned ST_ANGLE = 1;
  localparam int unsigned ST_PHASE = 2;
  localparam int unsigned ST_TRIG = 5;
  localparam int unsigned ST_UV_PROD = 6;
  localparam int unsigned ST_UV = 7;
  localparam int unsigned ST_PSI_PROD = 8;
  localparam int unsigned ST_PSI = 9;

  // Job constants
  logic        [    ROUND_W-1:0] gain_round_q;
  logic signed [      POS_W-1:0] gain_pos_x     [GAIN_LANES];
  logic signed [      POS_W-1:0] gain_pos_y     [GAIN_LANES];
  logic signed [GAIN_PROD_W-1:0] gain_prod_x    [GAIN_LANES];
  logic signed [GAIN_PROD_W-1:0] gain_prod_y    [GAIN_LANES];
  logic                          gain_busy;
  logic                          gain_last;
  logic                          gain_done_q;
  logic signed [      POS_W-1:0] load_pos_x_s1  [    N_HALF];
  logic signed [      POS_W-1:0] load_pos_y_s1  [    N_HALF];
  logic        [    SCALE_W-1:0] load_scale_s1;
  logic signed [GAIN_PROD_W-1:0] load_prod_x_s2 [    N_HALF];
  logic signed [GAIN_PROD_W-1:0] load_prod_y_s2 [    N_HALF];
  logic signed [     GAIN_W-1:0] gain_x_q       [    N_HALF];
  logic signed [     GAIN_W-1:0] gain_y_q       [    N_HALF];
  logic                          load_bank;
  logic                          load_smooth_s1;
  logic                          smooth_q;

  assign load_bank = sched_all_desc[search_steer_job.slot].bank;

  // Count the product rounds after a load, two elements a round
  assign gain_busy = gain_round_q != ROUND_W'(GAIN_ROUNDS);
  assign gain_last = gain_round_q == ROUND_W'(GAIN_ROUNDS - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_round_q <= ROUND_W'(GAIN_ROUNDS);
      gain_done_q  <= 1'b0;
    end else if (search_steer_load) begin
      gain_round_q <= '0;
      gain_done_q  <= 1'b0;
    end else begin
      if (gain_busy) begin
        gain_round_q <= gain_round_q + 1'b1;
      end
      gain_done_q <= gain_last;
    end
  end

  // Hold the bank's smoothing mode
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_smooth_s1 <= 1'b0;
      smooth_q       <= 1'b0;
    end else begin
      if (search_steer_load) begin
        load_smooth_s1 <= cfg_all_tab[load_bank].smooth;
      end
      if (gain_done_q) begin
        smooth_q <= load_smooth_s1;
      end
    end
  end

  // Capture the bank positions and the merged scale
  always_ff @(posedge clk) begin
    if (search_steer_load) begin
      for (int k = 0; k < N_HALF; k++) begin
        if (k < SUB_HALF && cfg_all_tab[load_bank].smooth) begin
          load_pos_x_s1[k] <= cfg_all_tab[load_bank].sub_x[k];
          load_pos_y_s1[k] <= cfg_all_tab[load_bank].sub_y[k];
        end else begin
          load_pos_x_s1[k] <= cfg_all_tab[load_bank].pos_x[k];
          load_pos_y_s1[k] <= cfg_all_tab[load_bank].pos_y[k];
        end
      end
      load_scale_s1 <= search_steer_job.scale;
    end
  end

  // Multiply positions by the scale, two elements a round. A point requested in the cycle after
  // the load first reads the constants nine cycles after the load, and they are ready after six.
  always_comb begin
    for (int m = 0; m < GAIN_LANES; m++) begin
      gain_pos_x[m] = '0;
      gain_pos_y[m] = '0;
      for (int k = 0; k < N_HALF; k++) begin
        if (k % GAIN_LANES == m && gain_round_q == ROUND_W'(k / GAIN_LANES)) begin
          gain_pos_x[m] = load_pos_x_s1[k];
          gain_pos_y[m] = load_pos_y_s1[k];
        end
      end
      gain_prod_x[m] = gain_pos_x[m] * $signed({1'b0, load_scale_s1});
      gain_prod_y[m] = gain_pos_y[m] * $signed({1'b0, load_scale_s1});
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < N_HALF; k++) begin
      if (gain_busy && gain_round_q == ROUND_W'(k / GAIN_LANES)) begin
        load_prod_x_s2[k] <= gain_prod_x[k%GAIN_LANES];
        load_prod_y_s2[k] <= gain_prod_y[k%GAIN_LANES];
      end
    end
  end

  // Round to turns per unit direction cosine
  always_ff @(posedge clk) begin
    if (gain_done_q) begin
      for (int k = 0; k < N_HALF; k++) begin
        gain_x_q[k] <= GAIN_W'((load_prod_x_s2[k] + GAIN_PROD_W'(1 << (GAIN_SHIFT - 1))) >>> GAIN_SHIFT);
        gain_y_q[k] <= GAIN_W'((load_prod_y_s2[k] + GAIN_PROD_W'(1 << (GAIN_SHIFT - 1))) >>> GAIN_SHIFT);
      end
    end
  end

  for (genvar lane = 0; lane < STEER_LANES; lane++) begin : g_lane
    logic           [      STAGES-1:0] valid_q;
    sdw_steer_req_t                    point_q         [STAGES];
    logic           [ANGLE_PROD_W-1:0] angle_el_prod_q;
    logic           [ANGLE_PROD_W-1:0] angle_az_prod_q;
    logic           [      TURN_W-1:0] phase_el_q;
    logic           [      TURN_W-1:0] phase_az_q;
    logic signed    [     STEER_W-1:0] sin_el;
    logic signed    [     STEER_W-1:0] cos_el;
    logic signed    [     STEER_W-1:0] cos_az;
    logic signed    [     STEER_W-1:0] sin_az;
    logic signed    [ TRIG_PROD_W-1:0] u_prod_q;
    logic signed    [ TRIG_PROD_W-1:0] v_prod_q;
    logic signed    [        UV_W-1:0] u_q;
    logic signed    [        UV_W-1:0] v_q;
    logic signed    [  PSI_PROD_W-1:0] psi_x_prod_q    [N_HALF];
    logic signed    [  PSI_PROD_W-1:0] psi_y_prod_q    [N_HALF];
    logic           [      TURN_W-1:0] psi_q           [N_HALF];
    logic signed    [     STEER_W-1:0] psi_sin_value   [N_HALF];
    logic signed    [     STEER_W-1:0] psi_cos_value   [N_HALF];

    // Advance the valid chain
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q <= '0;
      end else if (search_steer_clear) begin
        valid_q <= '0;
      end else begin
        valid_q <= {valid_q[STAGES-2:0], search_steer_valid[lane]};
      end
    end

    // Carry the request beside the data
    always_ff @(posedge clk) begin
      if (search_steer_valid[lane]) begin
        point_q[0] <= search_steer_req[lane];
      end
      for (int s = 1; s < STAGES; s++) begin
        if (valid_q[s-1]) begin
          point_q[s] <= point_q[s-1];
        end
      end
    end

    // Scale angles to turns
    always_ff @(posedge clk) begin
      if (valid_q[ST_REQ]) begin
        angle_el_prod_q <= ANGLE_PROD_W'(point_q[ST_REQ].el) * ANGLE_PROD_W'(ANGLE_K);
        angle_az_prod_q <= ANGLE_PROD_W'(point_q[ST_REQ].az) * ANGLE_PROD_W'(ANGLE_K);
      end
    end

    // Round the angle phases
    always_ff @(posedge clk) begin
      if (valid_q[ST_ANGLE]) begin
        phase_el_q <= TURN_W'((angle_el_prod_q + ANGLE_ROUND) >> ANGLE_SHIFT);
        phase_az_q <= TURN_W'((angle_az_prod_q + ANGLE_ROUND) >> ANGLE_SHIFT);
      end
    end

    // Look up sin(el), cos(az) and sin(az)
    sdw_steer_sine #(
        .TURN_W(TURN_W),
        .COSINE(1'b0)
    ) u_el (
        .clk      (clk),
        .table_en (valid_q[ST_PHASE]),
        .interp_en(valid_q[ST_PHASE+1]),
        .sum_en   (valid_q[ST_PHASE+2]),
        .phase    (phase_el_q),
        .sin_value(sin_el),
        .cos_value(cos_el)
    );

    sdw_steer_sine #(
        .TURN_W(TURN_W)
    ) u_az (
        .clk      (clk),
        .table_en (valid_q[ST_PHASE]),
        .interp_en(valid_q[ST_PHASE+1]),
        .sum_en   (valid_q[ST_PHASE+2]),
        .phase    (phase_az_q),
        .sin_value(sin_az),
        .cos_value(cos_az)
    );

    // Form the direction cosine products
    always_ff @(posedge clk) begin
      if (valid_q[ST_TRIG]) begin
        u_prod_q <= sin_el * cos_az;
        v_prod_q <= sin_el * sin_az;
      end
    end

    // Round u and v
    always_ff @(posedge clk) begin
      if (valid_q[ST_UV_PROD]) begin
        u_q <= UV_W'((u_prod_q + TRIG_PROD_W'(1 << (UV_SHIFT - 1))) >>> UV_SHIFT);
        v_q <= UV_W'((v_prod_q + TRIG_PROD_W'(1 << (UV_SHIFT - 1))) >>> UV_SHIFT);
      end
    end

    // Multiply by the element gains
    always_ff @(posedge clk) begin
      if (valid_q[ST_UV]) begin
        for (int k = 0; k < N_HALF; k++) begin
          psi_x_prod_q[k] <= PSI_PROD_W'(gain_x_q[k]) * PSI_PROD_W'(u_q);
          psi_y_prod_q[k] <= PSI_PROD_W'(gain_y_q[k]) * PSI_PROD_W'(v_q);
        end
      end
    end

    // Sum into wrapping element phases
    always_ff @(posedge clk) begin
      if (valid_q[ST_PSI_PROD]) begin
        for (int k = 0; k < N_HALF; k++) begin
          psi_q[k] <= TURN_W'((PSI_SUM_W'(psi_x_prod_q[k]) + PSI_SUM_W'(psi_y_prod_q[k]) +
                               PSI_SUM_W'(1 << (PSI_SHIFT - 1))) >> PSI_SHIFT);
        end
      end
    end

    // Look up cos psi and sin psi
    for (genvar k = 0; k < N_HALF; k++) begin : g_elem
      sdw_steer_sine #(
          .TURN_W(TURN_W)
      ) u_psi (
          .clk      (clk),
          .table_en (valid_q[ST_PSI]),
          .interp_en(valid_q[ST_PSI+1]),
          .sum_en   (valid_q[ST_PSI+2]),
          .phase    (psi_q[k]),
          .sin_value(psi_sin_value[k]),
          .cos_value(psi_cos_value[k])
      );
    end

    // Keep the subarray lanes in smoothing mode
    always_comb begin
      for (int k = 0; k < N_HALF; k++) begin
        if (!smooth_q || k < SUB_HALF) begin
          steer_search_vec[lane].sin_psi[k] = psi_sin_value[k];
          steer_search_vec[lane].cos_psi[k] = psi_cos_value[k];
        end else if (k == SUB_CENTRE) begin
          steer_search_vec[lane].sin_psi[k] = '0;
          steer_search_vec[lane].cos_psi[k] = CENTRE_VALUE;
        end else begin
          steer_search_vec[lane].sin_psi[k] = '0;
          steer_search_vec[lane].cos_psi[k] = '0;
        end
      end
    end

    assign steer_search_vec[lane].point = point_q[STAGES-1];
    assign steer_search_valid[lane] = valid_q[STAGES-1];
  end

endmodule
