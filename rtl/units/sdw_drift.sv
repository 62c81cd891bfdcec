// Carrier drift removal and calibration

module sdw_drift
  import sdw_pkg::*;
  import sdw_cordic_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         sched_all_abort,
    input  logic                         ingest_drift_valid,
    output logic                         drift_ingest_ready,
    input  sdw_ing_smp_t                 ingest_drift_smp,
    input  sdw_job_desc_t  [ N_JOBS-1:0] sched_all_desc,
    input  sdw_bank_dual_t [N_BANKS-1:0] cfg_all_dual,
    output logic                         drift_cfg_cal_valid,
    output sdw_cal_req_t                 drift_cfg_cal_req,
    input  sdw_cal_coef_t                cfg_drift_cal_coef,
    output logic                         drift_sched_evt_valid,
    output sdw_drift_evt_t               drift_sched_evt,
    output logic                         drift_cov_valid,
    input  logic                         cov_drift_ready,
    output sdw_cal_smp_t                 drift_cov_smp
);

  // Widths of the estimate
  localparam int unsigned ZW = CORDIC_ANGLE_W;
  localparam int unsigned TH_W = 30;
  localparam int unsigned STEP_W = 32;
  localparam int unsigned VIN_W = 40;
  localparam int unsigned SH_W = 6;
  localparam int unsigned ROT_W = 22;
  localparam int unsigned ROT_FRAC = 4;
  localparam int unsigned ROT_ITER = 16;
  localparam int unsigned ROT_LAT = ROT_ITER + 1;
  localparam int unsigned ACC_W = 26;
  localparam int unsigned REF_IDX_W = $clog2(N_REF);
  localparam int unsigned SW_DEPTH = N_ELEM * SNAP_MAX;
  localparam int unsigned SW_ADDR_W = $clog2(SW_DEPTH);
  localparam int unsigned EMIT_W = SW_ADDR_W + 1;
  localparam int unsigned RX_COUNT_W = SW_ADDR_W + 1;
  localparam int unsigned N_MODES = 4;
  localparam int unsigned LAMBDA_BASE = 5;
  localparam int unsigned PREF_W = 2 * IQ_W + REF_IDX_W;
  localparam int unsigned PSW_W = 2 * IQ_W + SW_ADDR_W;
  localparam int unsigned Z_W = PREF_W + 1;
  localparam int unsigned W_W = PSW_W + 1;
  localparam int unsigned M_W = 8;
  localparam int unsigned FIFO_DEPTH = 32;
  localparam int unsigned FIFO_CNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned FLIGHT_W = 6;
  localparam int unsigned REQ_DELAY = ROT_LAT - CAL_RD_LAT;
  localparam int unsigned COH_WAIT = 5;
  localparam int unsigned WAIT_W = 3;
  localparam logic [TH_W-1:0] ROUND_HALF = TH_W'(1) << (TH_W - ZW - 1);
  localparam logic signed [PHASE_W-1:0] STEP16_MAX = (1 <<< (PHASE_W - 1)) - 1;
  localparam logic signed [PHASE_W-1:0] TONE_STEP = 1 <<< (PHASE_W - 2);

  typedef enum logic [1:0] {
    KIND_REF,
    KIND_BRIDGE,
    KIND_EMIT
  } rot_kind_e;

  typedef struct packed {
    rot_kind_e         kind;
    logic              bridge_used;
    logic              eop;
    logic [PORT_W-1:0] port;
  } rot_side_t;

  typedef struct packed {
    logic              eop;
    logic [PORT_W-1:0] port;
  } cal_side_t;

  // Working bands of the reference position p0, by mode (dual, 2 us slots)
  localparam logic [N_PORT-1:0] REF_BAND[N_MODES] = '{
      32'h0000_FFFF,
      32'h0000_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF
  };

  typedef enum logic [3:0] {
    D_RX,
    D_SETTLE,
    D_CHECK,
    D_GATE,
    D_VEC1,
    D_ROT_REF,
    D_ROT_BRIDGE,
    D_ROT_WAIT,
    D_VEC2,
    D_PICK,
    D_FINAL,
    D_JUDGE,
    D_EVENT,
    D_EMIT
  } drift_state_e;

  drift_state_e                   state_q;
  logic                           running_q;

  // Job being estimated
  sdw_job_tag_t                   tag_q;
  sdw_status_e                    in_status_q;
  logic          [    SNAP_W-1:0] n_snap_q;
  sdw_status_e                    status_q;
  sdw_status_e                    gate_status;
  sdw_job_desc_t                  desc;
  logic                           slot_2us;
  logic          [    PREF_W-1:0] ref_limit_q;
  logic          [     PSW_W-1:0] sw_limit_q;
  logic                           job_dual;
  logic                           in_dual;
  logic          [    SNAP_W-1:0] whole_sweeps;
  logic          [    SNAP_W-1:0] bridge_span_q;
  logic          [     PSW_W-1:0] sw_power_q;
  logic                           ref_outside_q;

  // Receive side
  logic                           rx_take;
  logic                           rx_restart;
  logic          [ REF_IDX_W-1:0] ref_rd_index;
  logic signed   [      IQ_W-1:0] ref_rd_i;
  logic signed   [      IQ_W-1:0] ref_rd_q;
  logic          [ SW_ADDR_W-1:0] sw_rd_index;
  logic signed   [      IQ_W-1:0] sw_rd_i;
  logic signed   [      IQ_W-1:0] sw_rd_q;
  logic          [    PORT_W-1:0] sw_rd_port;
  logic                           rx_settled;
  logic          [RX_COUNT_W-1:0] sw_count;
  logic          [    PREF_W-1:0] ref_power;
  logic          [     PSW_W-1:0] sw_power_head;
  logic          [     PSW_W-1:0] sw_power_tail;
  logic signed   [       Z_W-1:0] ref_step_re;
  logic signed   [       Z_W-1:0] ref_step_im;
  logic signed   [       W_W-1:0] pair_re;
  logic signed   [       W_W-1:0] pair_im;
  logic          [ SW_ADDR_W-1:0] pair_count;
  logic                           saturated;
  logic          [    PORT_W-1:0] ref_port;
  logic          [    PORT_W-1:0] bridge_pos;
  logic          [ SW_ADDR_W-1:0] bridge_index;

  // Vectoring engines and the turn choice
  logic                           vec_start;
  logic signed   [     VIN_W-1:0] vec_a_x;
  logic signed   [     VIN_W-1:0] vec_a_y;
  logic signed   [     VIN_W-1:0] vec_b_x;
  logic signed   [     VIN_W-1:0] vec_b_y;
  logic                           vec_a_done;
  logic                           vec_b_done;
  logic          [        ZW-1:0] vec_a_angle;
  logic          [        ZW-1:0] vec_b_angle;
  logic signed   [     VIN_W-1:0] vec_a_mag;
  logic signed   [     VIN_W-1:0] vec_b_mag;
  logic          [      SH_W-1:0] vec_a_shift;
  logic          [      SH_W-1:0] vec_b_shift;
  logic                           vec_a_seen_q;
  logic                           vec_b_seen_q;
  logic                           vec_both;
  logic                           pick_start;
  logic                           pick_done;
  logic signed   [       M_W-1:0] pick_turns;

  logic signed   [        ZW-1:0] ref_angle_q;
  logic signed   [        ZW-1:0] pair_angle_q;
  logic signed   [        ZW-1:0] bridge_angle_q;
  logic          [     VIN_W-1:0] ref_mag_q;
  logic          [      SH_W-1:0] ref_shift_q;
  logic                           refine_q;
  logic signed   [     ACC_W-1:0] sum_r_re_q;
  logic signed   [     ACC_W-1:0] sum_r_im_q;
  logic signed   [     ACC_W-1:0] sum_b_re_q;
  logic signed   [     ACC_W-1:0] sum_b_im_q;
  logic          [    SNAP_W-1:0] bridge_count_q;
  logic signed   [    STEP_W-1:0] step30_q;
  logic signed   [   PHASE_W-1:0] step16_q;
  logic          [    WAIT_W-1:0] wait_q;
  logic signed   [     PHASE_W:0] tone_offset;
  logic          [   PHASE_W-1:0] tone_distance;

  // Coherence test
  logic          [          35:0] mag_hi_c1;
  logic          [          35:0] mag_lo_c1;
  logic          [          32:0] pow_hi_c1;
  logic          [          33:0] pow_lo_c1;
  logic          [          55:0] mag_c2;
  logic          [          50:0] pow_c2;
  logic          [          55:0] mag_c3;
  logic          [          50:0] pow_c3;
  logic                           incoherent_q;

  // Issue into the rotator
  logic          [      TH_W-1:0] theta_q;
  logic          [      TH_W-1:0] theta_step_q;
  logic          [    EMIT_W-1:0] issue_count_q;
  logic                           issue;
  logic                           issue_valid_q;
  logic signed   [      IQ_W-1:0] issue_i_q;
  logic signed   [      IQ_W-1:0] issue_q_q;
  logic          [        ZW-1:0] issue_angle_q;
  rot_side_t                      issue_side_q;
  rot_side_t                      issue_side;
  logic signed   [      IQ_W-1:0] issue_i;
  logic signed   [      IQ_W-1:0] issue_q;
  logic          [  FLIGHT_W-1:0] est_flight_q;
  logic          [  FLIGHT_W-1:0] emit_flight_q;
  logic          [    EMIT_W-1:0] emit_total;
  logic                           emit_room;

  // Rotator, calibration and output
  logic                           rot_valid;
  logic signed   [     ROT_W-1:0] rot_x;
  logic signed   [     ROT_W-1:0] rot_y;
  rot_side_t                      rot_side;
  logic                           cal_in_valid;
  cal_side_t                      cal_in_side;
  logic                           cal_valid;
  logic signed   [      IQ_W-1:0] cal_i;
  logic signed   [      IQ_W-1:0] cal_q;
  cal_side_t                      cal_side;
  logic          [ REQ_DELAY-1:0] req_valid_q;
  logic                           req_bank_q     [REQ_DELAY];
  logic          [CAL_ADDR_W-1:0] req_addr_q     [REQ_DELAY];
  sdw_job_tag_t                   out_tag_q;
  sdw_status_e                    out_status_q;
  logic          [    SNAP_W-1:0] out_n_snap_q;
  sdw_cal_smp_t                   fifo_in;
  logic                           fifo_in_ready;
  logic          [FIFO_CNT_W-1:0] fifo_count;
  logic                           event_q;

  assign desc               = sched_all_desc[tag_q.slot];
  assign slot_2us           = desc.hdr.slot_2us;

  // Mode of the job, from the bank of the beat's slot
  assign in_dual            = cfg_all_dual[sched_all_desc[ingest_drift_smp.tag.slot].bank].dual;
  assign whole_sweeps       = job_dual ? (n_snap_q >> 1) : n_snap_q;

  // Receive buffers and sums
  assign drift_ingest_ready = running_q && (state_q == D_RX);
  assign rx_take            = ingest_drift_valid && drift_ingest_ready;

  sdw_drift_rx u_rx (
      .clk          (clk),
      .rst_n        (rst_n),
      .clr          (sched_all_abort),
      .restart      (rx_restart),
      .in_valid     (rx_take),
      .in_smp       (ingest_drift_smp),
      .in_dual      (in_dual),
      .ref_rd_index (ref_rd_index),
      .ref_rd_i     (ref_rd_i),
      .ref_rd_q     (ref_rd_q),
      .sw_rd_index  (sw_rd_index),
      .sw_rd_i      (sw_rd_i),
      .sw_rd_q      (sw_rd_q),
      .sw_rd_port   (sw_rd_port),
      .settled      (rx_settled),
      .dual         (job_dual),
      .sw_count     (sw_count),
      .ref_power    (ref_power),
      .sw_power_head(sw_power_head),
      .sw_power_tail(sw_power_tail),
      .ref_step_re  (ref_step_re),
      .ref_step_im  (ref_step_im),
      .pair_re      (pair_re),
      .pair_im      (pair_im),
      .pair_count   (pair_count),
      .saturated    (saturated),
      .ref_port     (ref_port),
      .bridge_pos   (bridge_pos)
  );

  // Vectoring of the reference and pair sums, then of the bridge ends
  assign vec_start = (state_q == D_GATE && gate_status == ST_OK) ||
                     (state_q == D_ROT_WAIT && est_flight_q == '0);
  assign vec_a_x = (state_q == D_GATE) ? VIN_W'(ref_step_re) : VIN_W'(sum_r_re_q);
  assign vec_a_y = (state_q == D_GATE) ? VIN_W'(ref_step_im) : VIN_W'(sum_r_im_q);
  assign vec_b_x = (state_q == D_GATE) ? VIN_W'(pair_re) : VIN_W'(sum_b_re_q);
  assign vec_b_y = (state_q == D_GATE) ? VIN_W'(pair_im) : VIN_W'(sum_b_im_q);
  assign vec_both = (vec_a_seen_q || vec_a_done) && (vec_b_seen_q || vec_b_done);

  sdw_drift_vec #(
      .VIN_W(VIN_W)
  ) u_vec_a (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (sched_all_abort),
      .start    (vec_start),
      .in_x     (vec_a_x),
      .in_y     (vec_a_y),
      .done     (vec_a_done),
      .out_angle(vec_a_angle),
      .out_mag  (vec_a_mag),
      .out_shift(vec_a_shift)
  );

  sdw_drift_vec #(
      .VIN_W(VIN_W)
  ) u_vec_b (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (sched_all_abort),
      .start    (vec_start),
      .in_x     (vec_b_x),
      .in_y     (vec_b_y),
      .done     (vec_b_done),
      .out_angle(vec_b_angle),
      .out_mag  (vec_b_mag),
      .out_shift(vec_b_shift)
  );

  assign pick_start = (state_q == D_VEC2) && vec_both;

  sdw_drift_pick u_pick (
      .clk         (clk),
      .rst_n       (rst_n),
      .clr         (sched_all_abort),
      .start       (pick_start),
      .ref_angle   (ref_angle_q),
      .pair_angle  (pair_angle_q),
      .bridge_angle(bridge_angle_q),
      .slot_2us    (slot_2us),
      .dual        (job_dual),
      .bridge_pos  (bridge_pos),
      .bridge_count(bridge_count_q),
      .done        (pick_done),
      .best_turns  (pick_turns)
  );

  // Hold the input off in the first cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // Sequence the job
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= D_RX;
      vec_a_seen_q <= 1'b0;
      vec_b_seen_q <= 1'b0;
      wait_q       <= '0;
      event_q      <= 1'b0;
    end else if (sched_all_abort) begin
      state_q      <= D_RX;
      vec_a_seen_q <= 1'b0;
      vec_b_seen_q <= 1'b0;
      wait_q       <= '0;
      event_q      <= 1'b0;
    end else begin
      event_q <= 1'b0;
      if (vec_start) begin
        vec_a_seen_q <= 1'b0;
        vec_b_seen_q <= 1'b0;
      end else begin
        vec_a_seen_q <= (vec_a_seen_q || vec_a_done) && !vec_both;
        vec_b_seen_q <= (vec_b_seen_q || vec_b_done) && !vec_both;
      end
      unique case (state_q)
        D_RX: begin
          if (rx_take && ingest_drift_smp.eop) begin
            state_q <= D_SETTLE;
          end
        end
        D_SETTLE: begin
          if (rx_settled) begin
            state_q <= D_CHECK;
          end
        end
        D_CHECK: state_q <= D_GATE;
        D_GATE:  state_q <= (gate_status == ST_OK) ? D_VEC1 : D_EVENT;
        D_VEC1: begin
          if (vec_both) begin
            state_q <= refine_q ? D_ROT_REF : D_FINAL;
            wait_q  <= '0;
          end
        end
        D_ROT_REF: begin
          if (issue_count_q == EMIT_W'(N_REF - 1)) begin
            state_q <= D_ROT_BRIDGE;
          end
        end
        D_ROT_BRIDGE: begin
          if (issue_count_q == EMIT_W'(bridge_span_q - 1'b1)) begin
            state_q <= D_ROT_WAIT;
          end
        end
        D_ROT_WAIT: begin
          if (est_flight_q == '0) begin
            state_q <= D_VEC2;
          end
        end
        D_VEC2: begin
          if (vec_both) begin
            state_q <= D_PICK;
          end
        end
        D_PICK: begin
          if (pick_done) begin
            state_q <= D_FINAL;
          end
        end
        D_FINAL: begin
          // Wait for the coherence products, which trail the first vectoring by four cycles
          wait_q <= wait_q + 1'b1;
          if (wait_q == WAIT_W'(COH_WAIT)) begin
            state_q <= D_JUDGE;
          end
        end
        D_JUDGE: state_q <= D_EVENT;
        D_EVENT: begin
          if (emit_flight_q == '0) begin
            state_q <= D_EMIT;
            event_q <= 1'b1;
          end
        end
        default: begin
          if (issue && issue_side.eop) begin
            state_q <= D_RX;
          end
        end
      endcase
    end
  end

  assign rx_restart = (state_q == D_EMIT) && issue && issue_side.eop;

  // Latch the marker, then judge the job
  always_ff @(posedge clk) begin
    if (rx_take && ingest_drift_smp.eop) begin
      tag_q       <= ingest_drift_smp.tag;
      in_status_q <= ingest_drift_smp.err;
      n_snap_q    <= ingest_drift_smp.n_snap;
    end
    if (state_q == D_CHECK) begin
      ref_limit_q   <= PREF_W'(desc.param.power_min) << REF_IDX_W;
      sw_limit_q    <= PSW_W'(PSW_W'(desc.param.power_min) * PSW_W'(n_snap_q)) << ELEM_W;
      sw_power_q    <= (whole_sweeps >= SNAP_W'(2)) ? sw_power_head + sw_power_tail : sw_power_head;
      refine_q      <= pair_count != '0;
      bridge_span_q <= whole_sweeps;
    end
    if (state_q == D_GATE) begin
      status_q      <= gate_status;
      ref_outside_q <= 1'b0;
    end
    if (state_q == D_JUDGE) begin
      ref_outside_q <= refine_q && !REF_BAND[{job_dual, slot_2us}][bridge_pos];
      if (incoherent_q) begin
        status_q <= ST_ERR_COHERE;
      end else if (tone_distance > desc.param.offset_max) begin
        status_q <= ST_ERR_OFFSET;
      end
    end
  end

  // Measure the step from the CTE tone
  assign tone_offset   = (PHASE_W + 1)'(step16_q) - (PHASE_W + 1)'(TONE_STEP);
  assign tone_distance = PHASE_W'(tone_offset[PHASE_W] ? -tone_offset : tone_offset);

  // Screen the packet before any estimate
  always_comb begin
    if (in_status_q != ST_OK) begin
      gate_status = in_status_q;
    end else if (saturated) begin
      gate_status = ST_ERR_SAT;
    end else if (ref_power < ref_limit_q || sw_power_q < sw_limit_q) begin
      gate_status = ST_ERR_POWER;
    end else begin
      gate_status = ST_OK;
    end
  end

  // Keep the angles and form the step
  always_ff @(posedge clk) begin
    if (state_q == D_GATE) begin
      step30_q <= '0;
      step16_q <= '0;
    end
    if (state_q == D_VEC1 && vec_both) begin
      ref_angle_q  <= vec_a_angle;
      ref_mag_q    <= vec_a_mag;
      ref_shift_q  <= vec_a_shift;
      pair_angle_q <= vec_b_angle;
      step30_q     <= STEP_W'(signed'(vec_a_angle)) <<< (TH_W - ZW);
    end
    if (state_q == D_VEC2 && vec_both) begin
      bridge_angle_q <= vec_b_angle - vec_a_angle;
    end
    if (state_q == D_PICK && pick_done) begin
      step30_q <= STEP_W'(((STEP_W + M_W)'(pair_angle_q) <<< (TH_W - ZW)) +
                          ((STEP_W + M_W)'(pick_turns) <<< TH_W) >>>
                          (LAMBDA_BASE + 32'(job_dual) + 32'(slot_2us)));
    end
    if (state_q == D_FINAL) begin
      step16_q <= clamp_step(step30_q);
    end
  end

  function automatic logic signed [PHASE_W-1:0] clamp_step(logic signed [STEP_W-1:0] value);
    logic signed [STEP_W-1:0] rounded;
    rounded = (value + (STEP_W'(1) <<< (TH_W - PHASE_W - 1))) >>> (TH_W - PHASE_W);
    if (rounded > STEP_W'(STEP16_MAX)) begin
      return STEP16_MAX;
    end else if (rounded < -STEP_W'(STEP16_MAX)) begin
      return -STEP16_MAX;
    end
    return PHASE_W'(rounded);
  endfunction

  // Compare the reference coherence with its limit
  always_ff @(posedge clk) begin
    mag_hi_c1    <= 36'(ref_mag_q[VIN_W-1:20]) * 36'(CORDIC_KINV);
    mag_lo_c1    <= 36'(ref_mag_q[19:0]) * 36'(CORDIC_KINV);
    pow_hi_c1    <= 33'(ref_power[PREF_W-1:18]) * 33'(desc.param.coherence_min);
    pow_lo_c1    <= 34'(ref_power[17:0]) * 34'(desc.param.coherence_min);
    mag_c2       <= (56'(mag_hi_c1) << 20) + 56'(mag_lo_c1);
    pow_c2       <= (51'(pow_hi_c1) << 18) + 51'(pow_lo_c1);
    mag_c3       <= mag_c2 >> ref_shift_q;
    pow_c3       <= pow_c2;
    incoherent_q <= 56'(pow_c3) > mag_c3;
  end

  // Pick the next sample for the rotator
  // The pipeline behind the rotator never stalls, so a sample is issued only while the output FIFO
  // has room for it and for everything already in flight.
  assign emit_total = (status_q == ST_OK) ? EMIT_W'({n_snap_q, 4'b0}) : '0;
  assign emit_room  = (FIFO_CNT_W + 1)'(fifo_count) + (FIFO_CNT_W + 1)'(emit_flight_q) <
                      (FIFO_CNT_W + 1)'(FIFO_DEPTH);
  assign issue      = (state_q == D_ROT_REF) || (state_q == D_ROT_BRIDGE) ||
                      (state_q == D_EMIT && emit_room);

  assign ref_rd_index = REF_IDX_W'(issue_count_q);
  assign bridge_index = job_dual ? {issue_count_q[0], bridge_pos}
                                 : {issue_count_q[1:0], bridge_pos[ELEM_W-1:0]};
  assign sw_rd_index = (state_q == D_ROT_BRIDGE) ? bridge_index : SW_ADDR_W'(issue_count_q);

  always_comb begin
    issue_side = '0;
    issue_i    = sw_rd_i;
    issue_q    = sw_rd_q;
    unique case (state_q)
      D_ROT_REF: begin
        issue_side.kind = KIND_REF;
        issue_i         = ref_rd_i;
        issue_q         = ref_rd_q;
      end
      D_ROT_BRIDGE: begin
        issue_side.kind = KIND_BRIDGE;
        issue_side.bridge_used = (sw_rd_port == ref_port) && (RX_COUNT_W'(bridge_index) < sw_count);
      end
      default: begin
        issue_side.kind = KIND_EMIT;
        if (issue_count_q == emit_total) begin
          issue_side.eop = 1'b1;
          issue_i        = '0;
          issue_q        = '0;
        end else begin
          issue_side.port = sw_rd_port;
        end
      end
    endcase
  end

  // Step the phase accumulator
  always_ff @(posedge clk) begin
    if (state_q == D_VEC1 && vec_both) begin
      theta_q <= ROUND_HALF - (TH_W'(signed'(vec_a_angle)) << 8) + (TH_W'(signed'(vec_a_angle)) << 5);
      theta_step_q <= TH_W'(signed'(vec_a_angle)) << (TH_W - ZW);
      issue_count_q <= '0;
      bridge_count_q <= '0;
    end
    if (state_q == D_ROT_REF) begin
      if (issue_count_q == EMIT_W'(N_REF - 1)) begin
        theta_q       <= ROUND_HALF;
        theta_step_q  <= TH_W'(pair_angle_q) << (TH_W - ZW);
        issue_count_q <= '0;
      end else begin
        theta_q       <= theta_q + theta_step_q;
        issue_count_q <= issue_count_q + 1'b1;
      end
    end
    if (state_q == D_ROT_BRIDGE) begin
      theta_q       <= theta_q + theta_step_q;
      issue_count_q <= issue_count_q + 1'b1;
      if (issue_side.bridge_used) begin
        bridge_count_q <= bridge_count_q + 1'b1;
      end
    end
    if (state_q == D_EVENT) begin
      theta_q <= ROUND_HALF + (TH_W'(step30_q) << 3) +
                 (slot_2us ? (TH_W'(step30_q) << 1) : TH_W'(step30_q));
      theta_step_q <= TH_W'(step30_q) << (slot_2us ? 2 : 1);
      issue_count_q <= '0;
    end
    if (state_q == D_EMIT && issue) begin
      theta_q       <= theta_q + theta_step_q;
      issue_count_q <= issue_count_q + 1'b1;
    end
  end

  // Register the issue and count what is in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_q <= 1'b0;
      est_flight_q  <= '0;
      emit_flight_q <= '0;
      req_valid_q   <= '0;
    end else if (sched_all_abort) begin
      issue_valid_q <= 1'b0;
      est_flight_q  <= '0;
      emit_flight_q <= '0;
      req_valid_q   <= '0;
    end else begin
      issue_valid_q <= issue;
      est_flight_q <= est_flight_q + FLIGHT_W'(issue && state_q != D_EMIT) -
                      FLIGHT_W'(rot_valid && rot_side.kind != KIND_EMIT);
      emit_flight_q <= emit_flight_q + FLIGHT_W'(issue && state_q == D_EMIT) - FLIGHT_W'(cal_valid);
      req_valid_q <= {
        req_valid_q[REQ_DELAY-2:0],
        issue_valid_q && issue_side_q.kind == KIND_EMIT && !issue_side_q.eop
      };
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      issue_i_q     <= issue_i;
      issue_q_q     <= issue_q;
      issue_angle_q <= -theta_q[TH_W-1-:ZW];
      issue_side_q  <= issue_side;
    end
  end

  // Delay the calibration read to meet the rotator output
  // The read cannot be held, so it is made CAL_RD_LAT cycles before its sample leaves the rotator.
  always_ff @(posedge clk) begin
    req_bank_q[0] <= desc.bank;
    req_addr_q[0] <= {issue_side_q.port[PORT_W-1], desc.hdr.channel, issue_side_q.port[ELEM_W-1:0]};
    for (int s = 1; s < REQ_DELAY; s++) begin
      req_bank_q[s] <= req_bank_q[s-1];
      req_addr_q[s] <= req_addr_q[s-1];
    end
  end

  assign drift_cfg_cal_valid    = req_valid_q[REQ_DELAY-1];
  assign drift_cfg_cal_req.bank = req_bank_q[REQ_DELAY-1];
  assign drift_cfg_cal_req.addr = req_addr_q[REQ_DELAY-1];

  // De-rotate
  sdw_cordic_rot #(
      .T     (rot_side_t),
      .IN_W  (IQ_W),
      .FRAC  (ROT_FRAC),
      .W     (ROT_W),
      .N_ITER(ROT_ITER)
  ) u_rot (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (sched_all_abort),
      .in_valid (issue_valid_q),
      .in_i     (issue_i_q),
      .in_q     (issue_q_q),
      .in_angle (issue_angle_q),
      .in_side  (issue_side_q),
      .out_valid(rot_valid),
      .out_x    (rot_x),
      .out_y    (rot_y),
      .out_side (rot_side)
  );

  // Sum the bridge ends
  always_ff @(posedge clk) begin
    if (state_q == D_VEC1 && vec_both) begin
      sum_r_re_q <= '0;
      sum_r_im_q <= '0;
      sum_b_re_q <= '0;
      sum_b_im_q <= '0;
    end else if (rot_valid && rot_side.kind == KIND_REF) begin
      sum_r_re_q <= sum_r_re_q + ACC_W'(rot_x);
      sum_r_im_q <= sum_r_im_q + ACC_W'(rot_y);
    end else if (rot_valid && rot_side.kind == KIND_BRIDGE && rot_side.bridge_used) begin
      sum_b_re_q <= sum_b_re_q + ACC_W'(rot_x);
      sum_b_im_q <= sum_b_im_q + ACC_W'(rot_y);
    end
  end

  // Calibrate, remove the gain and round
  assign cal_in_valid = rot_valid && rot_side.kind == KIND_EMIT;
  assign cal_in_side  = '{eop: rot_side.eop, port: rot_side.port};

  sdw_drift_cal #(
      .T       (cal_side_t),
      .ROT_W   (ROT_W),
      .ROT_FRAC(ROT_FRAC)
  ) u_cal (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (sched_all_abort),
      .in_valid (cal_in_valid),
      .in_x     (rot_x),
      .in_y     (rot_y),
      .in_coef  (cfg_drift_cal_coef),
      .in_side  (cal_in_side),
      .out_valid(cal_valid),
      .out_i    (cal_i),
      .out_q    (cal_q),
      .out_side (cal_side)
  );

  // Hold the emitting job for the output beats
  always_ff @(posedge clk) begin
    if (state_q == D_EVENT && emit_flight_q == '0) begin
      out_tag_q    <= tag_q;
      out_status_q <= status_q;
      out_n_snap_q <= n_snap_q;
    end
  end

  always_comb begin
    fifo_in        = '0;
    fifo_in.tag    = out_tag_q;
    fifo_in.eop    = cal_side.eop;
    fifo_in.n_snap = out_n_snap_q;
    fifo_in.err    = ST_OK;
    if (cal_side.eop) begin
      fifo_in.err = out_status_q;
      if (out_status_q != ST_OK) begin
        fifo_in.n_snap = '0;
      end
    end else begin
      fifo_in.pol  = cal_side.port[PORT_W-1];
      fifo_in.elem = cal_side.port[ELEM_W-1:0];
      fifo_in.i    = cal_i;
      fifo_in.q    = cal_q;
    end
  end

  sdw_fifo #(
      .T    (sdw_cal_smp_t),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (sched_all_abort),
      .in_valid (cal_valid),
      .in_ready (fifo_in_ready),
      .in_data  (fifo_in),
      .out_valid(drift_cov_valid),
      .out_ready(cov_drift_ready),
      .out_data (drift_cov_smp),
      .count    (fifo_count)
  );

  // Post the step once per job
  assign drift_sched_evt_valid       = event_q;
  assign drift_sched_evt.slot        = tag_q.slot;
  assign drift_sched_evt.offset_step = step16_q;
  assign drift_sched_evt.ref_outside = ref_outside_q;

endmodule
