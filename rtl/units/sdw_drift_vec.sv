// Iterative CORDIC vectoring

module sdw_drift_vec
  import sdw_cordic_pkg::*;
#(
    parameter int unsigned VIN_W = 40,
    parameter int unsigned MAG_LEAD = 36,
    parameter int unsigned N_ITER = CORDIC_ATAN_N,
    localparam int unsigned SH_W = $clog2(MAG_LEAD + 1),
    localparam int unsigned ZW = CORDIC_ANGLE_W
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    clr,
    input  logic                    start,
    input  logic signed [VIN_W-1:0] in_x,
    input  logic signed [VIN_W-1:0] in_y,
    output logic                    done,
    output logic        [   ZW-1:0] out_angle,
    output logic signed [VIN_W-1:0] out_mag,
    output logic        [ SH_W-1:0] out_shift
);

  localparam int unsigned ITER_W = $clog2(N_ITER);
  localparam logic [ZW-1:0] HALF_TURN = ZW'(1) << (ZW - 1);

  typedef enum logic [2:0] {
    VEC_IDLE,
    VEC_LEAD,
    VEC_SHIFT,
    VEC_FLIP,
    VEC_ITER
  } vec_state_e;

  vec_state_e               state_q;
  logic        [ITER_W-1:0] iter_q;
  logic signed [ VIN_W-1:0] x_q;
  logic signed [ VIN_W-1:0] y_q;
  logic        [ VIN_W-1:0] span_q;
  logic        [  SH_W-1:0] shift_q;
  logic        [    ZW-1:0] angle_q;
  logic        [ VIN_W-1:0] mag_x;
  logic        [ VIN_W-1:0] mag_y;
  logic        [  SH_W-1:0] lead_shift;
  logic signed [ VIN_W-1:0] x_step;
  logic signed [ VIN_W-1:0] y_step;
  logic        [    ZW-1:0] atan_step;

  assign mag_x = in_x[VIN_W-1] ? VIN_W'(-in_x) : VIN_W'(in_x);
  assign mag_y = in_y[VIN_W-1] ? VIN_W'(-in_y) : VIN_W'(in_y);

  // Find the shift that puts the leading one at MAG_LEAD
  always_comb begin
    lead_shift = '0;
    for (int b = 0; b <= int'(MAG_LEAD); b++) begin
      if (span_q[b]) begin
        lead_shift = SH_W'(int'(MAG_LEAD) - b);
      end
    end
  end

  assign x_step    = x_q >>> iter_q;
  assign y_step    = y_q >>> iter_q;
  assign atan_step = CORDIC_ATAN[iter_q];

  // Sequence the steps
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= VEC_IDLE;
      iter_q  <= '0;
      done    <= 1'b0;
    end else if (clr) begin
      state_q <= VEC_IDLE;
      iter_q  <= '0;
      done    <= 1'b0;
    end else begin
      done <= 1'b0;
      unique case (state_q)
        VEC_IDLE: begin
          if (start) begin
            state_q <= VEC_LEAD;
          end
        end
        VEC_LEAD:  state_q <= VEC_SHIFT;
        VEC_SHIFT: state_q <= VEC_FLIP;
        VEC_FLIP: begin
          state_q <= VEC_ITER;
          iter_q  <= '0;
        end
        default: begin
          if (iter_q == ITER_W'(N_ITER - 1)) begin
            state_q <= VEC_IDLE;
            done    <= 1'b1;
          end else begin
            iter_q <= iter_q + 1'b1;
          end
        end
      endcase
    end
  end

  // Normalize, fold into the right half-plane and iterate
  always_ff @(posedge clk) begin
    unique case (state_q)
      VEC_IDLE: begin
        if (start) begin
          x_q    <= in_x;
          y_q    <= in_y;
          span_q <= mag_x | mag_y;
        end
      end
      VEC_LEAD: shift_q <= lead_shift;
      VEC_SHIFT: begin
        x_q <= x_q <<< shift_q;
        y_q <= y_q <<< shift_q;
      end
      VEC_FLIP: begin
        if (x_q[VIN_W-1]) begin
          x_q     <= -x_q;
          y_q     <= -y_q;
          angle_q <= HALF_TURN;
        end else begin
          angle_q <= '0;
        end
      end
      default: begin
        if (!y_q[VIN_W-1]) begin
          x_q     <= x_q + y_step;
          y_q     <= y_q - x_step;
          angle_q <= angle_q + atan_step;
        end else begin
          x_q     <= x_q - y_step;
          y_q     <= y_q + x_step;
          angle_q <= angle_q - atan_step;
        end
      end
    endcase
  end

  assign out_angle = angle_q;
  assign out_mag   = x_q;
  assign out_shift = shift_q;

endmodule
