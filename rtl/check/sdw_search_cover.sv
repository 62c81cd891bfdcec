// Search cover points

module sdw_search_cover
  import sdw_pkg::*;
#(
    parameter int unsigned ANG_W = 14
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             start,
    input logic        [         SRC_W-1:0] count,
    input logic signed [         ANG_W-1:0] start_el    [      MAX_SRC],
    input logic signed [         ANG_W-1:0] limit_el    [SEARCH_LIMITS],
    input logic        [       MAX_SRC-1:0] deciding,
    input logic                             stop        [      MAX_SRC],
    input logic signed [         ANG_W-1:0] next_el     [      MAX_SRC],
    input logic signed [               3:0] next_shift_i[      MAX_SRC],
    input logic        [SEARCH_PLACE_W-1:0] best_i_q    [      MAX_SRC],
    input logic                             second_q    [      MAX_SRC],
    input logic        [SEARCH_SCALE_W-1:0] scale_q     [      MAX_SRC],
    input logic                             issuing_q,
    input logic                             win_second_q,
    input logic        [SEARCH_SCALE_W-1:0] win_scale_q,
    input logic signed [         ANG_W-1:0] point_el,
    input logic signed [         ANG_W-1:0] point_az
);

  // Zenith zoom centre and full turn, in tenths of a degree
  localparam int signed ZENITH_ZOOM_EL = 15;
  localparam int signed AZ_TURN = 3600;
  localparam int signed AZ_HALF_TURN = 1800;

  logic zenith_start;
  logic part_step;

  // Flag a first zoom started from the zenith rule
  // Coarse rows lie on multiples of 3 degrees, so only the zenith rule starts at 1.5 degrees.
  always_comb begin
    zenith_start = 1'b0;
    for (int d = 0; d < MAX_SRC; d++) begin
      if (SRC_W'(d) < count && start_el[d] == ANG_W'(ZENITH_ZOOM_EL)) begin
        zenith_start = 1'b1;
      end
    end
  end

  // Flag a zoom 1 centre of scaled step held short of its limit
  always_comb begin
    part_step = 1'b0;
    for (int c = 0; c < MAX_SRC; c++) begin
      if (deciding[c] && !stop[c] && !second_q[c] && scale_q[c] != '0 &&
          int'(next_shift_i[c]) < int'(best_i_q[c]) - 3 && next_el[c] != limit_el[scale_q[c]]) begin
        part_step = 1'b1;
      end
    end
  end

  // First zoom centred on the zenith row
  c_zoom_zenith_row :
  cover property (@(posedge clk) disable iff (!rst_n) start && zenith_start);

  // Zoom points past the zenith, reflected
  c_zoom_over_zenith :
  cover property (@(posedge clk) disable iff (!rst_n) issuing_q && point_el < 0);

  // Zoom points across azimuth 0 and 360 degrees, before the wrap
  // Zoom 1 windows of twice and four times the elevation step
  c_zoom_scale_2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      issuing_q && !win_second_q && win_scale_q == SEARCH_SCALE_W'(1));

  c_zoom_scale_4 :
  cover property (@(posedge clk) disable iff (!rst_n)
      issuing_q && !win_second_q && win_scale_q == SEARCH_SCALE_W'(2));

  // Re-centred scaled window stopped part of a step below its limit
  c_zoom_part_step :
  cover property (@(posedge clk) disable iff (!rst_n) part_step);

  c_zoom_az_below_zero :
  cover property (@(posedge clk) disable iff (!rst_n) issuing_q && point_el >= 0 && point_az < 0);

  c_zoom_az_past_turn :
  cover property (@(posedge clk) disable iff (!rst_n)
      issuing_q && ((point_el >= 0 && point_az >= ANG_W'(AZ_TURN)) ||
                    (point_el < 0 && point_az >= ANG_W'(AZ_TURN - AZ_HALF_TURN))));

endmodule

bind sdw_search_zoom sdw_search_cover u_sdw_search_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .start       (start),
    .count       (count),
    .start_el    (start_el),
    .limit_el    (limit_el),
    .deciding    ({cand_q[2] == C_DECIDE, cand_q[1] == C_DECIDE, cand_q[0] == C_DECIDE}),
    .stop        (stop),
    .next_el     (next_el),
    .next_shift_i(next_shift_i),
    .best_i_q    (best_i_q),
    .second_q    (second_q),
    .scale_q     (scale_q),
    .issuing_q   (issuing_q),
    .win_second_q(win_second_q),
    .win_scale_q (win_scale_q),
    .point_el    (point_el),
    .point_az    (point_az)
);
