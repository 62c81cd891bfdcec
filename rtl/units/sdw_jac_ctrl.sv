// Jacobi array controller

module sdw_jac_ctrl
  import sdw_pkg::*;
#(
    parameter int unsigned N = JAC_N,
    parameter int unsigned SHIFT_W = 6,
    parameter int unsigned LOAD_BEAT_W = 5,
    parameter int unsigned COL_W = 5
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   sched_all_abort,
    input  logic                   in_ctrl_valid,
    output logic                   ctrl_in_ready_q,
    input  logic [    SWEEP_W-1:0] in_ctrl_sweeps,
    output logic [    SWEEP_W-1:0] ctrl_out_sweeps_q,
    output logic                   ctrl_array_load_q,
    output logic [LOAD_BEAT_W-1:0] ctrl_array_beat_q,
    output logic                   ctrl_dpe_iter_q,
    output logic [    SHIFT_W-1:0] ctrl_dpe_shift_q,
    output logic [    SHIFT_W-1:0] ctrl_dpe_shift_m1_q,
    output logic                   ctrl_ope_iter_q,
    output logic [    SHIFT_W-1:0] ctrl_ope_shift_q,
    output logic                   ctrl_dpe_conv_q,
    output logic                   ctrl_dpe_init_q,
    output logic                   ctrl_all_xchg_q,
    output logic                   ctrl_all_sh_q,
    output logic                   ctrl_all_shv_q,
    output logic                   ctrl_all_unload,
    output logic                   ctrl_out_valid_q,
    input  logic                   out_ctrl_ready,
    output logic [      COL_W-1:0] ctrl_out_col
);

  localparam int unsigned ITER = 22;
  localparam int unsigned STEP_CYCLES = 24;
  localparam int unsigned CONV_PHASE = ITER;
  localparam int unsigned XCHG_PHASE = ITER + 1;
  localparam int unsigned STEP_PHASE_W = $clog2(STEP_CYCLES);
  localparam int unsigned B_IN = (N * (N + 1) / 2 + MAT_LANES - 1) / MAT_LANES;
  localparam int unsigned STEP_W = $clog2(SWEEP_MAX * (N - 1) + 1);
  localparam int unsigned ACC_W = 34;
  // Use log2 of the product of (1 + 2^-2i), i = 1..22, with 32 fraction bits
  localparam logic [ACC_W-1:0] LOG2_GAIN = 34'h0_7073_69EC;
  localparam int unsigned SH_BIT = 32;
  localparam int unsigned SHV_BIT = 33;

  typedef enum logic [2:0] {
    ST_LOAD   = 3'd0,
    ST_FILL   = 3'd1,
    ST_INIT   = 3'd2,
    ST_RUN    = 3'd3,
    ST_FINAL  = 3'd4,
    ST_UNLOAD = 3'd5
  } jac_state_e;

  jac_state_e                    state_q;
  jac_state_e                    state_next;
  logic       [ LOAD_BEAT_W-1:0] in_count_q;
  logic       [STEP_PHASE_W-1:0] phase_q;
  logic       [STEP_PHASE_W-1:0] phase_next;
  logic       [      STEP_W-1:0] step_q;
  logic       [      STEP_W-1:0] steps_q;
  logic       [       ACC_W-1:0] acc_q;
  logic       [         COL_W:0] out_count_q;

  logic                          in_fire;
  logic                          in_last;
  logic                          out_take;
  logic                          out_load;
  logic                          step_start;
  logic       [     SWEEP_W-1:0] sweeps_limited;
  logic       [       ACC_W-1:0] acc_next;

  assign in_fire = in_ctrl_valid && ctrl_in_ready_q;
  assign in_last = in_count_q == LOAD_BEAT_W'(B_IN - 1);
  assign out_take = ctrl_out_valid_q && out_ctrl_ready;
  assign out_load = state_q == ST_UNLOAD && out_count_q < (COL_W + 1)'(N) &&
      (!ctrl_out_valid_q || out_ctrl_ready);
  assign ctrl_all_unload = out_load;
  assign ctrl_out_col = out_count_q[COL_W-1:0];

  // Limit the sweep count to the supported range
  always_comb begin
    if (in_ctrl_sweeps < SWEEP_W'(SWEEP_MIN)) begin
      sweeps_limited = SWEEP_W'(SWEEP_MIN);
    end else if (in_ctrl_sweeps > SWEEP_W'(SWEEP_MAX)) begin
      sweeps_limited = SWEEP_W'(SWEEP_MAX);
    end else begin
      sweeps_limited = in_ctrl_sweeps;
    end
  end

  // Advance the job state
  always_comb begin
    state_next = state_q;
    phase_next = phase_q;
    unique case (state_q)
      ST_LOAD: begin
        if (in_fire && in_last) state_next = ST_FILL;
      end
      ST_FILL:  state_next = ST_INIT;
      ST_INIT: begin
        state_next = ST_RUN;
        phase_next = '0;
      end
      ST_RUN: begin
        if (phase_q == STEP_PHASE_W'(XCHG_PHASE)) begin
          phase_next = '0;
          if (step_q == steps_q) state_next = ST_FINAL;
        end else begin
          phase_next = phase_q + 1'b1;
        end
      end
      ST_FINAL: state_next = ST_UNLOAD;
      ST_UNLOAD: begin
        if (out_take && out_count_q == (COL_W + 1)'(N)) state_next = ST_LOAD;
      end
      default:  state_next = ST_LOAD;
    endcase
    if (sched_all_abort) state_next = ST_LOAD;
  end

  assign step_start = state_next == ST_RUN && phase_next == '0;
  assign acc_next   = acc_q + LOG2_GAIN;

  // Hold the job state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q         <= ST_LOAD;
      phase_q         <= '0;
      ctrl_in_ready_q <= 1'b0;
    end else begin
      state_q         <= state_next;
      phase_q         <= phase_next;
      ctrl_in_ready_q <= state_next == ST_LOAD;
    end
  end

  // Count input beats and capture the sweep count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_count_q        <= '0;
      ctrl_out_sweeps_q <= SWEEP_W'(SWEEP_MIN);
      steps_q           <= '0;
    end else if (sched_all_abort) begin
      in_count_q <= '0;
    end else if (in_fire) begin
      in_count_q <= in_last ? '0 : in_count_q + 1'b1;
      if (in_last) begin
        ctrl_out_sweeps_q <= sweeps_limited;
        steps_q           <= STEP_W'(sweeps_limited * (N - 1));
      end
    end
  end

  // Write each beat into the array one cycle after it is taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_array_load_q <= 1'b0;
      ctrl_array_beat_q <= '0;
    end else begin
      ctrl_array_load_q <= in_fire && !sched_all_abort;
      if (in_fire) ctrl_array_beat_q <= in_count_q;
    end
  end

  // Count steps and accumulate the log2 gain
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q         <= '0;
      acc_q          <= '0;
      ctrl_all_sh_q  <= 1'b0;
      ctrl_all_shv_q <= 1'b0;
    end else if (state_next == ST_INIT || state_next == ST_FINAL) begin
      step_q         <= '0;
      acc_q          <= '0;
      ctrl_all_sh_q  <= 1'b0;
      ctrl_all_shv_q <= 1'b0;
    end else if (step_start) begin
      step_q         <= step_q + 1'b1;
      acc_q          <= acc_next;
      ctrl_all_sh_q  <= acc_next[SH_BIT] ^ acc_q[SH_BIT];
      ctrl_all_shv_q <= acc_next[SHV_BIT] ^ acc_q[SHV_BIT];
    end
  end

  // Register the array controls of the next cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_dpe_iter_q     <= 1'b0;
      ctrl_dpe_shift_q    <= '0;
      ctrl_dpe_shift_m1_q <= '0;
      ctrl_ope_iter_q     <= 1'b0;
      ctrl_ope_shift_q    <= '0;
      ctrl_dpe_conv_q     <= 1'b0;
      ctrl_dpe_init_q     <= 1'b0;
      ctrl_all_xchg_q     <= 1'b0;
    end else begin
      ctrl_dpe_iter_q <= state_next == ST_RUN && phase_next < STEP_PHASE_W'(ITER);
      ctrl_dpe_shift_q <= SHIFT_W'(phase_next) + 1'b1;
      ctrl_dpe_shift_m1_q <= SHIFT_W'(phase_next);
      ctrl_ope_iter_q     <= state_next == ST_RUN && phase_next != '0 &&
          phase_next <= STEP_PHASE_W'(ITER);
      ctrl_ope_shift_q <= SHIFT_W'(phase_next);
      ctrl_dpe_conv_q     <= (state_next == ST_RUN && phase_next == STEP_PHASE_W'(CONV_PHASE)) ||
          state_next == ST_FINAL;
      ctrl_dpe_init_q <= state_next == ST_INIT;
      ctrl_all_xchg_q <= state_next == ST_RUN && phase_next == STEP_PHASE_W'(XCHG_PHASE);
    end
  end

  // Hold one output beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_out_valid_q <= 1'b0;
      out_count_q      <= '0;
    end else if (sched_all_abort) begin
      ctrl_out_valid_q <= 1'b0;
      out_count_q      <= '0;
    end else if (out_load) begin
      ctrl_out_valid_q <= 1'b1;
      out_count_q      <= out_count_q + 1'b1;
    end else if (out_take) begin
      ctrl_out_valid_q <= 1'b0;
      if (out_count_q == (COL_W + 1)'(N)) out_count_q <= '0;
    end
  end

endmodule
