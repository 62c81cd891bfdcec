// Track filter sequencer and datapath

module sdw_track_filter
  import sdw_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               clr,
    input  logic                               start,
    input  sdw_peak_t         [   MAX_SRC-1:0] peaks,
    input  logic              [     SRC_W-1:0] n_src,
    input  logic              [DEV_ADDR_W-1:0] job_dev_addr,
    input  logic              [   EPOCH_W-1:0] job_epoch,
    input  logic              [      TS_W-1:0] job_timestamp,
    input  sdw_track_param_t                   job_param,
    output logic                               store_read,
    output logic                               store_write,
    output sdw_track_word_t                    store_write_word,
    input  sdw_track_word_t                    store_read_word,
    input  logic                               store_read_valid,
    input  logic                               finish_ready,
    output logic                               finish,
    output sdw_track_fields_t                  fields
);

  localparam int unsigned VEC_W = TRACK_VEC_W;
  localparam int unsigned RATE_W = TRACK_RATE_W;
  localparam int unsigned DIFF_W = VEC_W + 1;
  localparam int unsigned DIST_W = TRACK_DIST_W;
  localparam int unsigned W = TRACK_CORDIC_W;
  localparam int unsigned ZW = TRACK_ANGLE_W;
  localparam int unsigned FRAC_SHIFT = TRACK_CORDIC_FRAC - TRACK_VEC_FRAC;
  localparam int unsigned AXIS_W = $clog2(TRACK_AXES);
  localparam int unsigned EXP_BITS = $clog2(TS_W);
  localparam int unsigned NORM_W = TS_W / 2;
  localparam int unsigned GAIN_W = 18;
  localparam int unsigned INV_K_W = 20;

  // Multiplier shape
  localparam int unsigned MUL_A_W = 19;
  localparam int unsigned MUL_B_W = 35;
  localparam int unsigned ACC_W = 52;
  localparam int unsigned RES_W = 36;
  localparam int unsigned SHIFT_W = $clog2(ACC_W);
  localparam int unsigned SUM_W = RES_W + 1;

  // Fixed shifts of the roundings
  localparam int unsigned SHIFT_PREDICT = 16;
  localparam int unsigned SHIFT_GAIN = 8;
  localparam int unsigned SHIFT_NEWTON = 31;
  localparam int unsigned SHIFT_ELEV = 12;
  localparam int unsigned SEED_BIAS_BIT = 32;

  // Angles in 0.1 degree
  localparam int signed AZ_TURN = 3600;
  localparam int signed EL_TOP = 900;
  localparam int signed BASE_HALF_TURN = 1843200;
  localparam int unsigned ANGLE_W = ZW - TRACK_ANGLE_FRAC;

  typedef enum logic [4:0] {
    T_IDLE,
    T_READ,
    T_OWNER,
    T_DECIDE,
    T_ELEV,
    T_ELEV_WAIT,
    T_AZIM,
    T_AZIM_WAIT,
    T_PREDICT,
    T_PREDICT_WAIT,
    T_DIFF,
    T_ABS,
    T_SUM,
    T_GATE,
    T_NEW,
    T_RESIDUAL,
    T_ALPHA,
    T_ALPHA_WAIT,
    T_SEED,
    T_SEED_WAIT,
    T_NEWTON,
    T_NEWTON_WAIT,
    T_GAIN,
    T_GAIN_WAIT,
    T_RATE,
    T_RATE_WAIT,
    T_VEC_AZ,
    T_VEC_AZ_WAIT,
    T_VEC_EL,
    T_VEC_EL_WAIT,
    T_DONE
  } track_state_e;

  track_state_e state_q;
  logic [SRC_W-1:0] peak_q;
  logic [AXIS_W-1:0] axis_q;

  // Stored track and ownership
  logic signed [VEC_W-1:0] dir_q[TRACK_AXES];
  logic signed [RATE_W-1:0] rate_q[TRACK_AXES];
  logic [TRACK_UPDATES_W-1:0] updates_q;
  logic [TRACK_MISSES_W-1:0] misses_q;
  logic valid_q;
  logic addr_equal_q;
  logic epoch_equal_q;
  logic timeout_q;
  logic restart;
  logic [TS_W-1:0] dt_q;
  logic [TRACK_HORIZON_W-1:0] horizon_q;
  logic rate_ok_q;
  logic [EXP_BITS-1:0] exponent_q;
  logic [NORM_W-1:0] norm_q;

  // Peak vectors
  logic [1:0] quadrant_q;
  logic signed [ZW-1:0] turn_q;
  logic signed [W-1:0] xe_q;
  logic signed [W-1:0] ye_q;
  logic signed [VEC_W-1:0] m_q[MAX_SRC][TRACK_AXES];

  // Prediction and association
  logic signed [VEC_W-1:0] p_q[TRACK_AXES];
  logic signed [DIFF_W-1:0] r_q[TRACK_AXES];
  logic [DIFF_W-1:0] abs_q[TRACK_AXES];
  logic [DIST_W-1:0] best_distance_q;
  logic [SRC_W-1:0] best_peak_q;

  // Reciprocal and rate gain
  logic signed [MUL_B_W-1:0] s_q;
  logic signed [MUL_A_W-1:0] y1_q;
  logic signed [MUL_B_W-1:0] g_q;

  // Angles and record
  logic signed [W-1:0] rho_q;
  logic base_q;
  logic signed [ANGLE_W-1:0] az_round_q;
  logic [AZ_W-1:0] az_q;
  logic [EL_W-1:0] el_q;
  sdw_track_state_e track_state_q;

  // Engines
  logic cordic_start;
  logic cordic_vector;
  logic signed [W-1:0] cordic_start_x;
  logic signed [W-1:0] cordic_start_y;
  logic signed [ZW-1:0] cordic_start_z;
  logic cordic_done;
  logic signed [W-1:0] cordic_x;
  logic signed [W-1:0] cordic_y;
  logic signed [ZW-1:0] cordic_z;
  logic [GAIN_W-1:0] gain;
  logic [INV_K_W-1:0] inv_gain_sq;
  logic mul_start;
  logic signed [MUL_A_W-1:0] mul_a;
  logic signed [MUL_B_W-1:0] mul_b;
  logic [SHIFT_W-1:0] mul_shift;
  logic signed [ACC_W-1:0] mul_bias;
  logic mul_done;
  logic signed [RES_W-1:0] mul_result;
  logic [TRACK_RECIP_W-1:0] seed;

  // Shared combinational steps
  logic last_peak;
  logic last_axis;
  logic signed [DIFF_W-1:0] diff[TRACK_AXES];
  logic [DIST_W-1:0] distance;
  logic signed [SUM_W-1:0] sum;
  logic signed [VEC_W-1:0] sum_sat;
  logic sum_fits;
  logic signed [W-1:0] vec_x;
  logic signed [W-1:0] vec_y;
  logic signed [VEC_W-1:0] w_clamped;
  logic w_negative;
  logic angle_start;
  logic rate_write;
  logic [EXP_BITS-1:0] lead;
  logic [1:0] quadrant;
  logic signed [ANGLE_W-1:0] turn;
  logic signed [ANGLE_W-1:0] el_round;
  logic [SHIFT_W-1:0] rate_shift;

  // Round a CORDIC vector to the track fraction
  function automatic logic signed [VEC_W-1:0] round_vec(input logic signed [RES_W-1:0] value);
    logic signed [RES_W-1:0] biased;
    biased = value + RES_W'(1 << (FRAC_SHIFT - 1));
    return VEC_W'(biased >>> FRAC_SHIFT);
  endfunction

  // Round an angle with ten fraction bits
  function automatic logic signed [ANGLE_W-1:0] round_angle(input logic signed [ZW-1:0] value);
    logic signed [ZW-1:0] biased;
    biased = value + ZW'(1 << (TRACK_ANGLE_FRAC - 1));
    return ANGLE_W'(biased >>> TRACK_ANGLE_FRAC);
  endfunction

  sdw_track_cordic u_cordic (
      .clk         (clk),
      .rst_n       (rst_n),
      .clr         (clr),
      .start       (cordic_start),
      .start_vector(cordic_vector),
      .start_x     (cordic_start_x),
      .start_y     (cordic_start_y),
      .start_z     (cordic_start_z),
      .done        (cordic_done),
      .x           (cordic_x),
      .y           (cordic_y),
      .z           (cordic_z),
      .gain        (gain),
      .inv_gain_sq (inv_gain_sq)
  );

  sdw_track_mul #(
      .A_W   (MUL_A_W),
      .LIMB_W(17),
      .B_W   (MUL_B_W),
      .ACC_W (ACC_W),
      .RES_W (RES_W)
  ) u_mul (
      .clk        (clk),
      .rst_n      (rst_n),
      .clr        (clr),
      .start      (mul_start),
      .start_a    (mul_a),
      .start_b    (mul_b),
      .start_shift(mul_shift),
      .start_bias (mul_bias),
      .done       (mul_done),
      .result     (mul_result)
  );

  sdw_track_recip u_recip (
      .index(norm_q[NORM_W-2-:TRACK_RECIP_INDEX_W]),
      .seed (seed)
  );

  assign restart   = !valid_q || !addr_equal_q || !epoch_equal_q || timeout_q;
  assign last_peak = restart || (peak_q == n_src - 1'b1);
  assign last_axis = (axis_q == AXIS_W'(TRACK_AXES - 1));

  // Sequence the record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= T_IDLE;
      peak_q  <= '0;
      axis_q  <= '0;
    end else if (clr) begin
      state_q <= T_IDLE;
      peak_q  <= '0;
      axis_q  <= '0;
    end else begin
      unique case (state_q)
        T_IDLE:        if (start) state_q <= T_READ;
        T_READ:        state_q <= T_OWNER;
        T_OWNER:       state_q <= T_DECIDE;
        T_DECIDE:      state_q <= T_ELEV;
        T_ELEV:        state_q <= T_ELEV_WAIT;
        T_ELEV_WAIT:   if (cordic_done) state_q <= T_AZIM;
        T_AZIM:        state_q <= T_AZIM_WAIT;
        T_AZIM_WAIT: begin
          if (cordic_done) begin
            if (!last_peak) begin
              peak_q  <= peak_q + 1'b1;
              state_q <= T_ELEV;
            end else begin
              peak_q  <= '0;
              state_q <= restart ? T_NEW : T_PREDICT;
            end
          end
        end
        T_PREDICT:     state_q <= T_PREDICT_WAIT;
        T_PREDICT_WAIT: begin
          if (mul_done) begin
            axis_q  <= last_axis ? '0 : axis_q + 1'b1;
            state_q <= last_axis ? T_DIFF : T_PREDICT;
          end
        end
        T_DIFF:        state_q <= T_ABS;
        T_ABS:         state_q <= T_SUM;
        T_SUM: begin
          if (last_peak) begin
            state_q <= T_GATE;
          end else begin
            peak_q  <= peak_q + 1'b1;
            state_q <= T_DIFF;
          end
        end
        T_GATE: begin
          peak_q <= best_peak_q;
          if (best_distance_q <= DIST_W'(job_param.gate)) begin
            state_q <= T_RESIDUAL;
          end else if (misses_q < job_param.misses) begin
            state_q <= T_VEC_AZ;
          end else begin
            state_q <= T_NEW;
          end
        end
        T_NEW:         state_q <= T_VEC_AZ;
        T_RESIDUAL:    state_q <= T_ALPHA;
        T_ALPHA:       state_q <= T_ALPHA_WAIT;
        T_ALPHA_WAIT: begin
          if (mul_done) begin
            axis_q <= last_axis ? '0 : axis_q + 1'b1;
            if (!last_axis) begin
              state_q <= T_ALPHA;
            end else begin
              state_q <= rate_ok_q ? T_SEED : T_VEC_AZ;
            end
          end
        end
        T_SEED:        state_q <= T_SEED_WAIT;
        T_SEED_WAIT:   if (mul_done) state_q <= T_NEWTON;
        T_NEWTON:      state_q <= T_NEWTON_WAIT;
        T_NEWTON_WAIT: if (mul_done) state_q <= T_GAIN;
        T_GAIN:        state_q <= T_GAIN_WAIT;
        T_GAIN_WAIT:   if (mul_done) state_q <= T_RATE;
        T_RATE:        state_q <= T_RATE_WAIT;
        T_RATE_WAIT: begin
          if (mul_done) begin
            axis_q  <= last_axis ? '0 : axis_q + 1'b1;
            state_q <= last_axis ? T_VEC_AZ : T_RATE;
          end
        end
        T_VEC_AZ:      state_q <= T_VEC_AZ_WAIT;
        T_VEC_AZ_WAIT: if (cordic_done) state_q <= T_VEC_EL;
        T_VEC_EL:      state_q <= T_VEC_EL_WAIT;
        T_VEC_EL_WAIT: if (cordic_done) state_q <= T_DONE;
        T_DONE:        if (finish_ready) state_q <= start ? T_READ : T_IDLE;
        default:       state_q <= T_IDLE;
      endcase
      if (start) begin
        peak_q <= '0;
        axis_q <= '0;
      end
    end
  end

  // Read the track of the job's context slot
  assign store_read = (state_q == T_READ);

  // Take the stored track and compare its owner
  always_ff @(posedge clk) begin
    if (state_q == T_OWNER) begin
      valid_q       <= store_read_valid;
      addr_equal_q  <= (store_read_word.dev_addr == job_dev_addr);
      epoch_equal_q <= (store_read_word.epoch == job_epoch);
      dt_q          <= job_timestamp - store_read_word.stamp;
    end
  end

  // Find the leading one of dt
  always_comb begin
    lead = '0;
    for (int bit_index = 0; bit_index < TS_W; bit_index++) begin
      if (dt_q[bit_index]) lead = EXP_BITS'(bit_index);
    end
  end

  // Decide on a restart, the horizon and the rate update
  always_ff @(posedge clk) begin
    if (state_q == T_DECIDE) begin
      timeout_q  <= (dt_q > job_param.timeout);
      horizon_q  <= (dt_q > TS_W'(job_param.horizon)) ? job_param.horizon : TRACK_HORIZON_W'(dt_q);
      rate_ok_q  <= (dt_q != '0) && (dt_q >= TS_W'(job_param.dt_min));
      exponent_q <= lead;
      norm_q     <= NORM_W'((dt_q << (EXP_BITS'(TS_W - 1) - lead)) >> (TS_W - NORM_W));
    end
  end

  // Split the azimuth into a quarter turn and a rest
  always_comb begin
    logic [AZ_W-1:0] az;
    logic [AZ_W-1:0] quarter_start;
    az = peaks[peak_q].az;
    if (az >= AZ_W'(3150)) begin
      quadrant = 2'd0;
      quarter_start = AZ_W'(3600);
    end else if (az >= AZ_W'(2250)) begin
      quadrant = 2'd3;
      quarter_start = AZ_W'(2700);
    end else if (az >= AZ_W'(1350)) begin
      quadrant = 2'd2;
      quarter_start = AZ_W'(1800);
    end else if (az >= AZ_W'(450)) begin
      quadrant = 2'd1;
      quarter_start = AZ_W'(900);
    end else begin
      quadrant = 2'd0;
      quarter_start = '0;
    end
    turn = ANGLE_W'(signed'({1'b0, az})) - ANGLE_W'(signed'({1'b0, quarter_start}));
  end

  always_ff @(posedge clk) begin
    if (state_q == T_ELEV) begin
      quadrant_q <= quadrant;
      turn_q     <= ZW'(turn) <<< TRACK_ANGLE_FRAC;
    end
  end

  // Start the rotations and vectorings
  assign w_negative = dir_q[2][VEC_W-1];
  assign w_clamped = w_negative ? '0 : dir_q[2];
  assign vec_x = W'(dir_q[0]) <<< FRAC_SHIFT;
  assign vec_y = W'(dir_q[1]) <<< FRAC_SHIFT;

  always_comb begin
    cordic_start   = 1'b0;
    cordic_vector  = 1'b0;
    cordic_start_x = '0;
    cordic_start_y = '0;
    cordic_start_z = '0;
    unique case (state_q)
      T_ELEV: begin
        cordic_start   = 1'b1;
        cordic_start_x = W'(inv_gain_sq);
        cordic_start_z = ZW'({peaks[peak_q].el, {TRACK_ANGLE_FRAC{1'b0}}});
      end
      T_AZIM: begin
        cordic_start   = 1'b1;
        cordic_start_z = turn_q;
        unique case (quadrant_q)
          2'd0:    cordic_start_x = ye_q;
          2'd1:    cordic_start_y = ye_q;
          2'd2:    cordic_start_x = -ye_q;
          default: cordic_start_y = -ye_q;
        endcase
      end
      T_VEC_AZ: begin
        cordic_start   = 1'b1;
        cordic_vector  = 1'b1;
        cordic_start_x = vec_x[W-1] ? -vec_x : vec_x;
        cordic_start_y = vec_x[W-1] ? -vec_y : vec_y;
      end
      T_VEC_EL: begin
        cordic_start   = 1'b1;
        cordic_vector  = 1'b1;
        cordic_start_x = W'(mul_result);
        cordic_start_y = rho_q;
      end
      default: ;
    endcase
  end

  // Start the products
  assign rate_shift = SHIFT_W'(SHIFT_GAIN) + SHIFT_W'(exponent_q);

  always_comb begin
    mul_start = 1'b0;
    mul_a     = '0;
    mul_b     = '0;
    mul_shift = '0;
    mul_bias  = '0;
    unique case (state_q)
      T_AZIM: begin
        mul_start = 1'b1;
        mul_a     = MUL_A_W'(gain);
        mul_b     = MUL_B_W'(xe_q);
        mul_shift = SHIFT_W'(SHIFT_PREDICT);
        mul_bias  = ACC_W'(1) <<< (SHIFT_PREDICT - 1);
      end
      T_PREDICT: begin
        mul_start = 1'b1;
        mul_a     = MUL_A_W'(rate_q[axis_q]);
        mul_b     = MUL_B_W'(horizon_q);
        mul_shift = SHIFT_W'(SHIFT_PREDICT);
        mul_bias  = ACC_W'(1) <<< (SHIFT_PREDICT - 1);
      end
      T_ALPHA: begin
        mul_start = 1'b1;
        mul_a     = MUL_A_W'(r_q[axis_q]);
        mul_b     = MUL_B_W'(job_param.alpha);
        mul_shift = SHIFT_W'(SHIFT_GAIN);
        mul_bias  = ACC_W'(1) <<< (SHIFT_GAIN - 1);
      end
      T_SEED: begin
        mul_start = 1'b1;
        mul_a     = -MUL_A_W'(norm_q);
        mul_b     = MUL_B_W'(seed);
        mul_bias  = ACC_W'(1) <<< SEED_BIAS_BIT;
      end
      T_NEWTON: begin
        mul_start = 1'b1;
        mul_a     = MUL_A_W'(seed);
        mul_b     = s_q;
        mul_shift = SHIFT_W'(SHIFT_NEWTON);
        mul_bias  = ACC_W'(1) <<< (SHIFT_NEWTON - 1);
      end
      T_GAIN: begin
        mul_start = 1'b1;
        mul_a     = y1_q;
        mul_b     = MUL_B_W'(job_param.beta);
      end
      T_RATE: begin
        mul_start = 1'b1;
        mul_a     = MUL_A_W'(r_q[axis_q]);
        mul_b     = g_q;
        mul_shift = rate_shift;
        mul_bias  = ACC_W'(1) <<< (rate_shift - 1'b1);
      end
      T_VEC_AZ: begin
        mul_start = 1'b1;
        mul_a     = MUL_A_W'(gain);
        mul_b     = MUL_B_W'(w_clamped);
        mul_shift = SHIFT_W'(SHIFT_ELEV);
        mul_bias  = ACC_W'(1) <<< (SHIFT_ELEV - 1);
      end
      default: ;
    endcase
  end

  // Capture the peak vectors
  always_ff @(posedge clk) begin
    if (state_q == T_ELEV_WAIT && cordic_done) begin
      xe_q <= cordic_x;
      ye_q <= cordic_y;
    end
    if (state_q == T_AZIM_WAIT && cordic_done) begin
      m_q[peak_q][0] <= round_vec(RES_W'(cordic_x));
      m_q[peak_q][1] <= round_vec(RES_W'(cordic_y));
      m_q[peak_q][2] <= round_vec(mul_result);
    end
  end

  // Add a product to the prediction, the position or the rate and saturate
  always_comb begin
    logic signed [VEC_W-1:0] addend;
    unique case (state_q)
      T_ALPHA_WAIT: addend = p_q[axis_q];
      T_RATE_WAIT:  addend = rate_q[axis_q];
      default:      addend = dir_q[axis_q];
    endcase
    sum = SUM_W'(addend) + SUM_W'(mul_result);
    sum_fits = (sum[SUM_W-1:VEC_W-1] == '0) || (sum[SUM_W-1:VEC_W-1] == '1);
    if (sum_fits) begin
      sum_sat = sum[VEC_W-1:0];
    end else begin
      sum_sat = sum[SUM_W-1] ? {1'b1, {(VEC_W - 1) {1'b0}}} : {1'b0, {(VEC_W - 1) {1'b1}}};
    end
  end

  // Residual of the current peak
  always_comb begin
    for (int c = 0; c < TRACK_AXES; c++) begin
      diff[c] = DIFF_W'(m_q[peak_q][c]) - DIFF_W'(p_q[c]);
    end
  end

  assign distance   = DIST_W'(abs_q[0]) + DIST_W'(abs_q[1]) + DIST_W'(abs_q[2]);

  // Predict, associate and update
  assign rate_write = (state_q == T_RATE_WAIT) && mul_done;

  always_ff @(posedge clk) begin
    if (state_q == T_OWNER) begin
      for (int c = 0; c < TRACK_AXES; c++) begin
        dir_q[c]  <= signed'(store_read_word.dir[c]);
        rate_q[c] <= signed'(store_read_word.rate[c]);
      end
      updates_q <= store_read_word.updates;
      misses_q  <= store_read_word.misses;
    end
    if (state_q == T_PREDICT_WAIT && mul_done) begin
      p_q[axis_q] <= sum_sat;
    end
    if (state_q == T_DIFF || state_q == T_RESIDUAL) begin
      for (int c = 0; c < TRACK_AXES; c++) begin
        r_q[c] <= diff[c];
      end
    end
    if (state_q == T_ABS) begin
      for (int c = 0; c < TRACK_AXES; c++) begin
        abs_q[c] <= r_q[c][DIFF_W-1] ? DIFF_W'(-r_q[c]) : DIFF_W'(r_q[c]);
      end
    end
    if (state_q == T_SUM && (peak_q == '0 || distance < best_distance_q)) begin
      best_distance_q <= distance;
      best_peak_q <= peak_q;
    end
    if (state_q == T_ALPHA_WAIT && mul_done) begin
      dir_q[axis_q] <= sum_sat;
    end
    if (state_q == T_SEED_WAIT && mul_done) begin
      s_q <= MUL_B_W'(mul_result);
    end
    if (state_q == T_NEWTON_WAIT && mul_done) begin
      y1_q <= MUL_A_W'(mul_result);
    end
    if (state_q == T_GAIN_WAIT && mul_done) begin
      g_q <= MUL_B_W'(mul_result);
    end
    if (rate_write) begin
      rate_q[axis_q] <= sum_sat;
    end

    // Set the new track
    if (state_q == T_NEW) begin
      for (int c = 0; c < TRACK_AXES; c++) begin
        dir_q[c]  <= m_q[0][c];
        rate_q[c] <= '0;
      end
      updates_q     <= '0;
      misses_q      <= '0;
      track_state_q <= TRACK_NEW;
    end
    if (state_q == T_GATE && best_distance_q > DIST_W'(job_param.gate) &&
        misses_q < job_param.misses) begin
      for (int c = 0; c < TRACK_AXES; c++) begin
        dir_q[c] <= p_q[c];
      end
      misses_q      <= misses_q + 1'b1;
      track_state_q <= TRACK_COASTED;
    end
    if (state_q == T_RESIDUAL) begin
      updates_q     <= updates_q + TRACK_UPDATES_W'(updates_q != '1);
      misses_q      <= '0;
      track_state_q <= TRACK_UPDATED;
    end
  end

  // Turn the direction back into angles
  assign angle_start = (state_q == T_VEC_AZ);
  assign el_round = round_angle(cordic_z);

  always_ff @(posedge clk) begin
    if (angle_start) begin
      base_q <= vec_x[W-1];
    end
    if (state_q == T_VEC_AZ_WAIT && cordic_done) begin
      rho_q      <= cordic_x;
      az_round_q <= round_angle(cordic_z + (base_q ? ZW'(BASE_HALF_TURN) : '0));
    end
    if (state_q == T_VEC_EL) begin
      if (az_round_q < 0) begin
        az_q <= AZ_W'(az_round_q + ANGLE_W'(AZ_TURN));
      end else if (az_round_q >= ANGLE_W'(AZ_TURN)) begin
        az_q <= AZ_W'(az_round_q - ANGLE_W'(AZ_TURN));
      end else begin
        az_q <= AZ_W'(az_round_q);
      end
    end
    if (state_q == T_VEC_EL_WAIT && cordic_done) begin
      if (el_round < 0) begin
        el_q <= '0;
      end else if (el_round > ANGLE_W'(EL_TOP)) begin
        el_q <= EL_W'(EL_TOP);
      end else begin
        el_q <= EL_W'(el_round);
      end
    end
  end

  // Write the track and hand over the record
  assign finish = (state_q == T_DONE) && finish_ready && !clr;
  assign store_write = finish;

  always_comb begin
    store_write_word = '{
        misses: misses_q,
        updates: updates_q,
        rate: '0,
        dir: '0,
        stamp: job_timestamp,
        epoch: job_epoch,
        dev_addr: job_dev_addr
    };
    for (int c = 0; c < TRACK_AXES; c++) begin
      store_write_word.rate[c] = rate_q[c];
      store_write_word.dir[c]  = dir_q[c];
    end
  end

  always_comb begin
    fields = '{
        residual: '0,
        updates: updates_q,
        peak: '0,
        state: track_state_q,
        el: el_q,
        az: az_q
    };
    if (track_state_q != TRACK_NEW) begin
      fields.residual = (best_distance_q > DIST_W'({TRACK_RESIDUAL_W{1'b1}})) ? '1 :
          TRACK_RESIDUAL_W'(best_distance_q);
    end
    if (track_state_q == TRACK_UPDATED) begin
      fields.peak = best_peak_q;
    end
  end

endmodule
