// Whole-turn choice for the refined step

module sdw_drift_pick
  import sdw_cordic_pkg::*;
#(
    localparam int unsigned ZW = CORDIC_ANGLE_W,
    localparam int unsigned M_W = 8,
    localparam int unsigned POS_W = 5,
    localparam int unsigned COUNT_W = 3
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      clr,
    input  logic                      start,
    input  logic signed [     ZW-1:0] ref_angle,
    input  logic signed [     ZW-1:0] pair_angle,
    input  logic signed [     ZW-1:0] bridge_angle,
    input  logic                      slot_2us,
    input  logic                      dual,
    input  logic        [  POS_W-1:0] bridge_pos,
    input  logic        [COUNT_W-1:0] bridge_count,
    output logic                      done,
    output logic signed [    M_W-1:0] best_turns
);

  localparam int unsigned D_W = 32;
  localparam int unsigned N_W = 9;
  localparam int unsigned PROD_W = D_W + N_W;
  localparam int unsigned C_W = 16;
  localparam int unsigned SQ_W = 32;
  localparam int unsigned G_W = 12;
  localparam int unsigned GT_W = G_W + SQ_W;
  localparam int unsigned COST_W = 36;
  localparam int unsigned N_CAND = 5;
  localparam int unsigned CAND_W = $clog2(N_CAND);
  localparam int unsigned E1_SHIFT = 12;
  localparam int unsigned E2_SHIFT = 9;
  localparam int unsigned G_SHIFT = 6;
  localparam int unsigned PIPE = 7;
  localparam int unsigned LAMBDA_BASE = 5;
  localparam int unsigned NU_BASE = 6;
  localparam int unsigned N_MODES = 4;
  localparam int unsigned N_COUNTS = 4;

  // Bridge ratio N = base + step * p0, by mode (dual, 2 us slots)
  localparam logic [N_W-1:0] RATIO_BASE[N_MODES] = '{9'd11, 9'd13, 9'd11, 9'd13};
  localparam logic [3:0] RATIO_STEP_LOG2[N_MODES] = '{4'd2, 4'd3, 4'd2, 4'd3};

  // Misfit weights by mode (dual, 2 us slots) and bridge count
  localparam logic [G_W-1:0] WEIGHT[N_MODES][N_COUNTS] = '{
      '{12'd37, 12'd67, 12'd91, 12'd111},
      '{12'd149, 12'd267, 12'd365, 12'd446},
      '{12'd149, 12'd267, 12'd365, 12'd446},
      '{12'd594, 12'd1070, 12'd1459, 12'd1783}
  };

  typedef enum logic [1:0] {
    PICK_IDLE,
    PICK_SETUP,
    PICK_ROUND,
    PICK_RUN
  } pick_state_e;

  pick_state_e              state_q;
  logic        [CAND_W-1:0] issue_q;
  logic        [  PIPE-1:0] valid_q;
  logic signed [   D_W-1:0] d1_q;
  logic signed [   M_W-1:0] m0_q;
  logic        [   N_W-1:0] ratio_q;
  logic        [       1:0] nu_q;
  logic        [   G_W-1:0] weight_q;
  logic signed [   M_W-1:0] offset;
  logic        [       1:0] mode;
  logic        [       1:0] lambda_extra;
  logic        [       1:0] count_index;

  // Candidate pipeline registers
  logic signed [   M_W-1:0] m_s1;
  logic signed [   D_W-1:0] e1_s1;
  logic signed [   D_W-1:0] base_s1;
  logic signed [   M_W-1:0] m_s2;
  logic signed [   D_W-1:0] e1_s2;
  logic signed [PROD_W-1:0] prod_s2;
  logic signed [   M_W-1:0] m_s3;
  logic signed [   C_W-1:0] c1_s3;
  logic signed [    ZW-1:0] e2_s3;
  logic signed [   M_W-1:0] m_s4;
  logic        [  SQ_W-1:0] c1_sq_s4;
  logic        [  SQ_W-1:0] c2_sq_s4;
  logic signed [   M_W-1:0] m_s5;
  logic        [  SQ_W-1:0] c1_sq_s5;
  logic        [  GT_W-1:0] g_term_s5;
  logic signed [   M_W-1:0] m_s6;
  logic        [COST_W-1:0] cost_s6;
  logic        [COST_W-1:0] best_cost_q;
  logic                     have_best_q;

  logic        [    ZW-1:0] pred;
  logic signed [   C_W-1:0] c2;

  assign mode         = {dual, slot_2us};
  assign lambda_extra = 2'(dual) + 2'(slot_2us);
  assign count_index  = 2'(bridge_count - 1'b1);

  // Order of the candidates around the nearest turn
  always_comb begin
    unique case (issue_q)
      3'd0: offset = M_W'(0);
      3'd1: offset = -M_W'(1);
      3'd2: offset = M_W'(1);
      3'd3: offset = -M_W'(2);
      default: offset = M_W'(2);
    endcase
  end

  // Sequence setup and candidate issue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= PICK_IDLE;
      issue_q <= '0;
      valid_q <= '0;
      done    <= 1'b0;
    end else if (clr) begin
      state_q <= PICK_IDLE;
      issue_q <= '0;
      valid_q <= '0;
      done    <= 1'b0;
    end else begin
      done    <= 1'b0;
      valid_q <= {valid_q[PIPE-2:0], (state_q == PICK_RUN) && (issue_q < CAND_W'(N_CAND))};
      unique case (state_q)
        PICK_IDLE: begin
          if (start) begin
            state_q <= PICK_SETUP;
          end
        end
        PICK_SETUP: state_q <= PICK_ROUND;
        PICK_ROUND: begin
          state_q <= PICK_RUN;
          issue_q <= '0;
        end
        default: begin
          if (issue_q < CAND_W'(N_CAND)) begin
            issue_q <= issue_q + 1'b1;
          end
          if (valid_q[PIPE-1] && !valid_q[PIPE-2] && issue_q == CAND_W'(N_CAND)) begin
            state_q <= PICK_IDLE;
            done    <= 1'b1;
          end
        end
      endcase
    end
  end

  // Reference misfit, bridge ratio and weight
  always_ff @(posedge clk) begin
    if (state_q == PICK_IDLE && start) begin
      d1_q     <= (D_W'(ref_angle) <<< (LAMBDA_BASE + 32'(lambda_extra))) - D_W'(pair_angle);
      nu_q     <= lambda_extra;
      ratio_q  <= RATIO_BASE[mode] + (N_W'(bridge_pos) << RATIO_STEP_LOG2[mode]);
      weight_q <= WEIGHT[mode][count_index];
    end
    if (state_q == PICK_SETUP) begin
      m0_q <= M_W'((d1_q + (D_W'(1) << (ZW - 1))) >>> ZW);
    end
  end

  // Stage 1: candidate turns and both misfits before scaling
  always_ff @(posedge clk) begin
    m_s1    <= m0_q + offset;
    e1_s1   <= d1_q - (D_W'(m0_q + offset) <<< ZW);
    base_s1 <= D_W'(pair_angle) + (D_W'(m0_q + offset) <<< ZW);
  end

  // Stage 2: scale the phase over one sweep to the bridge lag
  always_ff @(posedge clk) begin
    m_s2    <= m_s1;
    e1_s2   <= e1_s1;
    prod_s2 <= PROD_W'(base_s1) * signed'({1'b0, ratio_q});
  end

  // Stage 3: wrap the bridge misfit to half a turn
  always_comb begin
    unique case (nu_q)
      2'd0: pred = prod_s2[NU_BASE+:ZW];
      2'd1: pred = prod_s2[NU_BASE+1+:ZW];
      default: pred = prod_s2[NU_BASE+2+:ZW];
    endcase
  end

  always_ff @(posedge clk) begin
    m_s3  <= m_s2;
    c1_s3 <= C_W'(e1_s2 >>> E1_SHIFT);
    e2_s3 <= bridge_angle - signed'(pred);
  end

  // Stage 4: square both misfits
  assign c2 = C_W'(e2_s3 >>> E2_SHIFT);

  always_ff @(posedge clk) begin
    m_s4     <= m_s3;
    c1_sq_s4 <= SQ_W'(SQ_W'(c1_s3) * SQ_W'(c1_s3));
    c2_sq_s4 <= SQ_W'(SQ_W'(c2) * SQ_W'(c2));
  end

  // Stage 5: weight the bridge misfit
  always_ff @(posedge clk) begin
    m_s5      <= m_s4;
    c1_sq_s5  <= c1_sq_s4;
    g_term_s5 <= GT_W'(weight_q) * GT_W'(c2_sq_s4);
  end

  // Stage 6: total cost
  always_ff @(posedge clk) begin
    m_s6    <= m_s5;
    cost_s6 <= COST_W'(c1_sq_s5) + COST_W'(g_term_s5 >> G_SHIFT);
  end

  // Stage 7: keep the first lowest cost
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      have_best_q <= 1'b0;
    end else if (clr || (state_q == PICK_IDLE && start)) begin
      have_best_q <= 1'b0;
    end else if (valid_q[PIPE-2]) begin
      have_best_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[PIPE-2] && (!have_best_q || cost_s6 < best_cost_q)) begin
      best_cost_q <= cost_s6;
      best_turns  <= m_s6;
    end
  end

endmodule
