// Track iterative CORDIC

module sdw_track_cordic
  import sdw_pkg::*;
#(
    localparam int unsigned W       = TRACK_CORDIC_W,
    localparam int unsigned ZW      = TRACK_ANGLE_W,
    localparam int unsigned ITER_W  = $clog2(TRACK_CORDIC_ITERS),
    localparam int unsigned GAIN_W  = 18,
    localparam int unsigned INV_K_W = 20
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      clr,
    input  logic                      start,
    input  logic                      start_vector,
    input  logic signed [      W-1:0] start_x,
    input  logic signed [      W-1:0] start_y,
    input  logic signed [     ZW-1:0] start_z,
    output logic                      done,
    output logic signed [      W-1:0] x,
    output logic signed [      W-1:0] y,
    output logic signed [     ZW-1:0] z,
    output logic        [ GAIN_W-1:0] gain,
    output logic        [INV_K_W-1:0] inv_gain_sq
);

  logic                     running_q;
  logic                     vector_q;
  logic        [ITER_W-1:0] iter_q;
  logic                     done_q;
  logic signed [     W-1:0] x_q;
  logic signed [     W-1:0] y_q;
  logic signed [    ZW-1:0] z_q;

  logic        [    ZW-1:0] atan;
  logic                     counter_clockwise;
  logic signed [     W-1:0] x_shift;
  logic signed [     W-1:0] y_shift;
  logic                     last;

  sdw_track_atan u_atan (
      .index      (iter_q),
      .atan       (atan),
      .gain       (gain),
      .inv_gain_sq(inv_gain_sq)
  );

  // Pick the turn of this iteration
  assign counter_clockwise = vector_q ? y_q[W-1] : !z_q[ZW-1];
  assign x_shift = x_q >>> iter_q;
  assign y_shift = y_q >>> iter_q;
  assign last = running_q && (iter_q == ITER_W'(TRACK_CORDIC_ITERS - 1));

  // Count the iterations
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      iter_q    <= '0;
      done_q    <= 1'b0;
    end else if (clr) begin
      running_q <= 1'b0;
      iter_q    <= '0;
      done_q    <= 1'b0;
    end else begin
      done_q <= last;
      if (start) begin
        running_q <= 1'b1;
        iter_q    <= '0;
      end else if (running_q) begin
        running_q <= !last;
        iter_q    <= iter_q + 1'b1;
      end
    end
  end

  // Load or turn the vector
  always_ff @(posedge clk) begin
    if (start) begin
      vector_q <= start_vector;
      x_q      <= start_x;
      y_q      <= start_y;
      z_q      <= start_z;
    end else if (running_q) begin
      if (counter_clockwise) begin
        x_q <= x_q - y_shift;
        y_q <= y_q + x_shift;
        z_q <= z_q - signed'(atan);
      end else begin
        x_q <= x_q + y_shift;
        y_q <= y_q - x_shift;
        z_q <= z_q + signed'(atan);
      end
    end
  end

  assign done = done_q;
  assign x = x_q;
  assign y = y_q;
  assign z = z_q;

endmodule
