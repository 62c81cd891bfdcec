// Zoom window assertions

module sdw_search_zoom_chk
  import sdw_pkg::*;
#(
    parameter int unsigned ANG_W = 14
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             clr,
    input logic                             start,
    input logic                             scale_enable,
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
    input logic        [ SEARCH_WALK_W-1:0] walks_q     [      MAX_SRC],
    input logic signed [         ANG_W-1:0] centre_el_q [      MAX_SRC],
    input logic                             fresh_q     [      MAX_SRC],
    input logic                             issuing_q,
    input logic                             win_second_q,
    input logic        [SEARCH_SCALE_W-1:0] win_scale_q,
    input logic signed [         ANG_W-1:0] point_el,
    input logic signed [         ANG_W-1:0] point_az
);

  localparam int HALF = 3;
  localparam int COARSE_STEP = 5;
  localparam int FINE_STEP = 1;
  localparam int EL_LOW = -45;
  localparam int AZ_LOW = -15;
  localparam int AZ_HIGH = 3614;

  logic                      active_q      [MAX_SRC];
  logic [SEARCH_SCALE_W-1:0] expect_scale  [MAX_SRC];
  int                        expect_el     [MAX_SRC];
  int                        first_el_q    [MAX_SRC];
  logic                      started_q     [MAX_SRC];
  logic                      held_q        [MAX_SRC];
  logic [SEARCH_SCALE_W-1:0] expect_scale_q[MAX_SRC];
  int                        expect_el_q   [MAX_SRC];
  logic [SEARCH_SCALE_W-1:0] scale_last_q  [MAX_SRC];
  int                        horizon;

  // Elevation step of a zoom
  function automatic int step_of(input logic second, input logic [SEARCH_SCALE_W-1:0] scale);
    return second ? FINE_STEP : COARSE_STEP * (1 << scale);
  endfunction

  // Centre limit of a zoom
  function automatic int limit_of(input logic second, input logic [SEARCH_SCALE_W-1:0] scale);
    return horizon - HALF * step_of(second, scale);
  endfunction

  assign horizon = int'(limit_el[SEARCH_LIMIT_FINE]) + HALF * FINE_STEP;

  // Work out the factor and first centre of every zoom 1
  always_comb begin
    for (int c = 0; c < MAX_SRC; c++) begin
      if (!scale_enable || int'(start_el[c]) < int'(SEARCH_SCALE_EL_2)) begin
        expect_scale[c] = '0;
      end else if (int'(start_el[c]) < int'(SEARCH_SCALE_EL_4)) begin
        expect_scale[c] = SEARCH_SCALE_W'(1);
      end else begin
        expect_scale[c] = SEARCH_SCALE_W'(2);
      end
      expect_el[c] = int'(start_el[c]);
      if (expect_el[c] > limit_of(1'b0, expect_scale[c])) begin
        expect_el[c] = limit_of(1'b0, expect_scale[c]);
      end
    end
  end

  // Track the candidates of the job and the first centre of each zoom
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < MAX_SRC; c++) begin
        active_q[c] <= 1'b0;
      end
    end else if (clr) begin
      for (int c = 0; c < MAX_SRC; c++) begin
        active_q[c] <= 1'b0;
      end
    end else if (start) begin
      for (int c = 0; c < MAX_SRC; c++) begin
        active_q[c] <= SRC_W'(c) < count;
      end
    end
  end

  // Keep the values of the cycle before
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < MAX_SRC; c++) begin
        started_q[c] <= 1'b0;
        held_q[c]    <= 1'b0;
      end
    end else begin
      for (int c = 0; c < MAX_SRC; c++) begin
        started_q[c] <= start && !clr && SRC_W'(c) < count;
        held_q[c]    <= active_q[c] && !start && !clr;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < MAX_SRC; c++) begin
      expect_scale_q[c] <= expect_scale[c];
      expect_el_q[c]    <= expect_el[c];
      scale_last_q[c]   <= scale_q[c];
      if (fresh_q[c]) begin
        first_el_q[c] <= int'(centre_el_q[c]);
      end
    end
  end

  // Limits of every step agree on the elevation limit of the grid
  for (genvar scale = 0; scale <= SEARCH_SCALE_MAX; scale++) begin : g_limit
    a_limit_steps :
    assert property (@(posedge clk) disable iff (!rst_n)
        active_q[0] |-> int'(limit_el[scale]) == limit_of(
        1'b0, SEARCH_SCALE_W'(scale)
    ));
  end

  for (genvar c = 0; c < MAX_SRC; c++) begin : g_cand

    // Factor and first centre from the start elevation and the mode
    a_start_scale :
    assert property (@(posedge clk) disable iff (!rst_n)
        started_q[c] |-> scale_q[c] == expect_scale_q[c] &&
        int'(centre_el_q[c]) == expect_el_q[c]);

    // Factor held for the whole job
    a_scale_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        held_q[c] |-> scale_q[c] == scale_last_q[c]);

    a_scale_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        active_q[c] |-> scale_q[c] <= SEARCH_SCALE_W'(SEARCH_SCALE_MAX) &&
        (scale_enable || scale_q[c] == '0));

    // Centre within the limit of its step
    a_centre_limit :
    assert property (@(posedge clk) disable iff (!rst_n)
        active_q[c] |-> int'(centre_el_q[c]) <= limit_of(
        second_q[c], scale_q[c]
    ));

    // Centre within the reach of the windows walked so far
    a_centre_reach :
    assert property (@(posedge clk) disable iff (!rst_n)
        active_q[c] && !fresh_q[c] |->
        int'(centre_el_q[c]) - first_el_q[c] <= HALF * int'(walks_q[c]) * step_of(
        second_q[c], scale_q[c]
    ) && first_el_q[c] - int'(centre_el_q[c]) <= HALF * int'(walks_q[c]) * step_of(
        second_q[c], scale_q[c]
    ));

    // A centre held back by the limit moves by the most steps that fit
    a_recentre_fit :
    assert property (@(posedge clk) disable iff (!rst_n)
        active_q[c] && deciding[c] && !stop[c] |->
        int'(next_el[c]) <= limit_of(
        second_q[c], scale_q[c]
    ) && int'(next_el[c]) - int'(centre_el_q[c]) == int'(next_shift_i[c]) * step_of(
        second_q[c], scale_q[c]
    ) && (int'(next_shift_i[c]) == int'(best_i_q[c]) - HALF || int'(next_el[c]) + step_of(
        second_q[c], scale_q[c]
    ) > limit_of(
        second_q[c], scale_q[c]
    )));
  end

  // Scaled windows stay clear of the zenith
  a_scaled_no_zenith :
  assert property (@(posedge clk) disable iff (!rst_n)
      issuing_q && !win_second_q && win_scale_q != '0 |-> point_el > 0);

  // Points need one reflection and one wrap at most
  a_point_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      issuing_q |-> int'(point_el) >= EL_LOW && int'(point_el) <= horizon &&
      int'(point_az) >= AZ_LOW && int'(point_az) <= AZ_HIGH);

endmodule

bind sdw_search_zoom sdw_search_zoom_chk u_sdw_search_zoom_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .clr         (clr),
    .start       (start),
    .scale_enable(scale_enable),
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
    .walks_q     (walks_q),
    .centre_el_q (centre_el_q),
    .fresh_q     (fresh_q),
    .issuing_q   (issuing_q),
    .win_second_q(win_second_q),
    .win_scale_q (win_scale_q),
    .point_el    (point_el),
    .point_az    (point_az)
);
