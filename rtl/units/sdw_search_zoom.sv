// Zoom windows of every candidate

module sdw_search_zoom
  import sdw_pkg::*;
#(
    localparam int unsigned ANG_W = 14
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  clr,
    input  logic                                  start,
    input  logic                                  scale_enable,
    input  logic             [         SRC_W-1:0] count,
    input  logic signed      [         ANG_W-1:0] start_el    [      MAX_SRC],
    input  logic signed      [         ANG_W-1:0] start_az    [      MAX_SRC],
    input  logic signed      [         ANG_W-1:0] limit_el    [SEARCH_LIMITS],
    input  logic                                  cost_valid,
    input  sdw_search_kind_e                      cost_kind,
    input  logic             [         SRC_W-1:0] cost_src,
    input  logic                                  cost_last,
    input  logic             [SEARCH_PLACE_W-1:0] cost_pos_i,
    input  logic             [SEARCH_PLACE_W-1:0] cost_pos_j,
    input  logic signed      [        COST_W-1:0] cost,
    input  logic             [          EL_W-1:0] cost_el,
    input  logic             [          AZ_W-1:0] cost_az,
    output logic                                  issue_valid,
    output logic             [          EL_W-1:0] issue_el,
    output logic             [          AZ_W-1:0] issue_az,
    output sdw_search_kind_e                      issue_kind,
    output logic             [         SRC_W-1:0] issue_src,
    output logic                                  issue_last,
    output logic             [SEARCH_PLACE_W-1:0] issue_pos_i,
    output logic             [SEARCH_PLACE_W-1:0] issue_pos_j,
    output logic                                  done,
    output logic signed      [        COST_W-1:0] best_cost   [      MAX_SRC],
    output logic             [          EL_W-1:0] best_el     [      MAX_SRC],
    output logic             [          AZ_W-1:0] best_az     [      MAX_SRC],
    output logic             [ SEARCH_WALK_W-1:0] walk_count  [      MAX_SRC],
    output logic                                  zoom_second [      MAX_SRC]
);

  localparam int unsigned SIDE = 7;
  localparam int unsigned HALF = 3;
  localparam int unsigned PLACE_W = SEARCH_PLACE_W;
  localparam int unsigned SHIFT_W = 4;
  localparam int signed AZ_HALF_TURN = 1800;
  localparam int signed AZ_TURN = 3600;

  typedef logic signed [ANG_W-1:0] angle_t;
  typedef logic signed [SHIFT_W-1:0] shift_t;
  typedef logic signed [SHIFT_W:0] place_t;
  typedef logic [SEARCH_SCALE_W-1:0] scale_t;

  typedef enum logic [2:0] {
    C_DONE   = 3'd0,
    C_READY  = 3'd1,
    C_ISSUE  = 3'd2,
    C_WAIT   = 3'd3,
    C_DECIDE = 3'd4
  } cand_e;

  // Candidate windows
  cand_e                           cand_q        [MAX_SRC];
  logic                            second_q      [MAX_SRC];
  scale_t                          scale_q       [MAX_SRC];
  logic        [SEARCH_WALK_W-1:0] walks_q       [MAX_SRC];
  angle_t                          centre_el_q   [MAX_SRC];
  angle_t                          centre_az_q   [MAX_SRC];
  shift_t                          shift_i_q     [MAX_SRC];
  shift_t                          shift_j_q     [MAX_SRC];
  logic                            fresh_q       [MAX_SRC];

  // Best point of each zoom
  logic                            best_valid_q  [MAX_SRC];
  logic signed [       COST_W-1:0] best_cost_q   [MAX_SRC];
  logic        [         EL_W-1:0] best_el_q     [MAX_SRC];
  logic        [         AZ_W-1:0] best_az_q     [MAX_SRC];
  logic        [      PLACE_W-1:0] best_i_q      [MAX_SRC];
  logic        [      PLACE_W-1:0] best_j_q      [MAX_SRC];

  // Zoom 1 start
  scale_t                          start_scale   [MAX_SRC];
  angle_t                          start_limit   [MAX_SRC];

  // Re-centring decision
  logic                            stop          [MAX_SRC];
  angle_t                          next_el       [MAX_SRC];
  angle_t                          next_az       [MAX_SRC];
  shift_t                          next_shift_i  [MAX_SRC];
  shift_t                          next_shift_j  [MAX_SRC];
  angle_t                          zoom2_el      [MAX_SRC];

  // Issue
  logic                            issuing_q;
  logic        [        SRC_W-1:0] src_q;
  logic        [        SRC_W-1:0] turn_q;
  logic        [      PLACE_W-1:0] pos_i_q;
  logic        [      PLACE_W-1:0] pos_j_q;
  angle_t                          win_el_q;
  angle_t                          win_az_q;
  logic                            win_second_q;
  scale_t                          win_scale_q;
  shift_t                          win_shift_i_q;
  shift_t                          win_shift_j_q;
  logic                            win_fresh_q;
  logic                            pick_any;
  logic        [        SRC_W-1:0] pick;
  logic        [      PLACE_W-1:0] first_i;
  logic        [      PLACE_W-1:0] first_j;
  logic                            has_next;
  logic        [      PLACE_W-1:0] next_i;
  logic        [      PLACE_W-1:0] next_j;
  angle_t                          point_el;
  angle_t                          point_az;
  angle_t                          norm_el;
  angle_t                          norm_az;
  logic                            done_q;

  // Offset of h steps, h being 5 in zoom 1 and 1 in zoom 2
  function automatic angle_t steps(input logic second, input shift_t count_steps);
    angle_t offset;
    offset = angle_t'(count_steps);
    return second ? offset : (offset <<< 2) + offset;
  endfunction

  // Offset of v steps, v being 5 shifted left by the scale in zoom 1 and 1 in zoom 2
  function automatic angle_t el_steps(input logic second, input scale_t scale,
                                      input shift_t count_steps);
    return second ? steps(1'b1, count_steps) : steps(1'b0, count_steps) <<< scale;
  endfunction

  // Position outside the window
  function automatic logic outside(input logic [PLACE_W-1:0] pos, input shift_t shift);
    place_t moved;
    moved = place_t'({1'b0, pos}) + place_t'(shift);
    return (moved < 0) || (moved > place_t'(SIDE - 1));
  endfunction

  // Whole row new to the window
  function automatic logic row_new(input logic fresh, input logic [PLACE_W-1:0] i,
                                   input shift_t shift_i);
    return fresh || outside(i, shift_i);
  endfunction

  // Row holding a new point
  function automatic logic row_used(input logic fresh, input logic [PLACE_W-1:0] i,
                                    input shift_t shift_i, input shift_t shift_j);
    return row_new(fresh, i, shift_i) || (shift_j != '0);
  endfunction

  // First new column of a row
  function automatic logic [PLACE_W-1:0] row_start(input logic fresh, input logic [PLACE_W-1:0] i,
                                                   input shift_t shift_i, input shift_t shift_j);
    if (row_new(fresh, i, shift_i) || shift_j < 0) begin
      return '0;
    end
    return PLACE_W'(shift_t'(SIDE) - shift_j);
  endfunction

  // Scale the zoom 1 elevation step of a smoothing job of two or more sources
  always_comb begin
    for (int c = 0; c < MAX_SRC; c++) begin
      if (!scale_enable || start_el[c] < angle_t'(SEARCH_SCALE_EL_2)) begin
        start_scale[c] = scale_t'(0);
      end else if (start_el[c] < angle_t'(SEARCH_SCALE_EL_4)) begin
        start_scale[c] = scale_t'(1);
      end else begin
        start_scale[c] = scale_t'(2);
      end
      start_limit[c] = limit_el[start_scale[c]];
    end
  end

  // Decide each candidate's next window
  always_comb begin
    for (int c = 0; c < MAX_SRC; c++) begin
      logic   border;
      logic   bound;
      shift_t di;
      angle_t reach;
      angle_t az_step;
      angle_t limit;
      border = (best_i_q[c] == '0) || (best_i_q[c] == PLACE_W'(SIDE - 1)) ||
          (best_j_q[c] == '0) || (best_j_q[c] == PLACE_W'(SIDE - 1));
      bound = second_q[c] ? (walks_q[c] == SEARCH_WALK_W'(SEARCH_WALK_2)) :
          (walks_q[c] == SEARCH_WALK_W'(SEARCH_WALK_1));
      limit = second_q[c] ? limit_el[SEARCH_LIMIT_FINE] : limit_el[scale_q[c]];
      di = shift_t'(best_i_q[c]) - shift_t'(HALF);

      // Move up by the most whole steps within the limit
      // Each of the three steps is compared with the limit in place of a divide. With a step of 10
      // or 20 the centre can stop short of the limit, because the first centre's lattice need not
      // meet it.
      if (di <= 0) begin
        next_shift_i[c] = di;
        next_el[c] = centre_el_q[c] + el_steps(second_q[c], scale_q[c], di);
      end else begin
        next_shift_i[c] = shift_t'(0);
        next_el[c] = centre_el_q[c];
      end
      for (int n = 1; n <= HALF; n++) begin
        reach = centre_el_q[c] + el_steps(second_q[c], scale_q[c], shift_t'(n));
        if (shift_t'(n) <= di && reach <= limit) begin
          next_shift_i[c] = shift_t'(n);
          next_el[c] = reach;
        end
      end
      next_shift_j[c] = shift_t'(best_j_q[c]) - shift_t'(HALF);

      az_step = centre_az_q[c] + steps(second_q[c], next_shift_j[c]);
      if (az_step < 0) begin
        next_az[c] = az_step + angle_t'(AZ_TURN);
      end else if (az_step >= angle_t'(AZ_TURN)) begin
        next_az[c] = az_step - angle_t'(AZ_TURN);
      end else begin
        next_az[c] = az_step;
      end

      stop[c] = !border || bound || (next_shift_i[c] == '0 && next_shift_j[c] == '0);
      zoom2_el[c] = (angle_t'(best_el_q[c]) > limit_el[SEARCH_LIMIT_FINE]) ?
          limit_el[SEARCH_LIMIT_FINE] : angle_t'(best_el_q[c]);
    end
  end

  // Pick the next ready candidate, turn by turn
  always_comb begin
    pick_any = 1'b0;
    pick = '0;
    for (int n = MAX_SRC - 1; n >= 0; n--) begin
      logic [SRC_W-1:0] c;
      c = SRC_W'((int'(turn_q) + n) % MAX_SRC);
      if (cand_q[c] == C_READY) begin
        pick_any = 1'b1;
        pick = c;
      end
    end
  end

  // Find the first new point of the picked window
  always_comb begin
    first_i = '0;
    first_j = '0;
    for (int i = SIDE - 1; i >= 0; i--) begin
      if (row_used(fresh_q[pick], PLACE_W'(i), shift_i_q[pick], shift_j_q[pick])) begin
        first_i = PLACE_W'(i);
        first_j = row_start(fresh_q[pick], PLACE_W'(i), shift_i_q[pick], shift_j_q[pick]);
      end
    end
  end

  // Step to the next new point of the window being issued
  always_comb begin
    has_next = 1'b0;
    next_i   = pos_i_q;
    next_j   = pos_j_q;
    if (pos_j_q != PLACE_W'(SIDE - 1) && (row_new(
            win_fresh_q, pos_i_q, win_shift_i_q
        ) || outside(
            pos_j_q + 1'b1, win_shift_j_q
        ))) begin
      has_next = 1'b1;
      next_j   = pos_j_q + 1'b1;
    end else begin
      for (int i = SIDE - 1; i >= 0; i--) begin
        if (PLACE_W'(i) > pos_i_q && row_used(
                win_fresh_q, PLACE_W'(i), win_shift_i_q, win_shift_j_q
            )) begin
          has_next = 1'b1;
          next_i   = PLACE_W'(i);
          next_j   = row_start(win_fresh_q, PLACE_W'(i), win_shift_i_q, win_shift_j_q);
        end
      end
    end
  end

  // Place the point and fold it onto the grid of directions
  assign point_el = win_el_q + el_steps(
      win_second_q, win_scale_q, shift_t'(pos_i_q) - shift_t'(HALF)
  );
  assign point_az = win_az_q + steps(win_second_q, shift_t'(pos_j_q) - shift_t'(HALF));

  always_comb begin
    angle_t az_turned;
    if (point_el < 0) begin
      norm_el   = -point_el;
      az_turned = point_az + angle_t'(AZ_HALF_TURN);
    end else begin
      norm_el   = point_el;
      az_turned = point_az;
    end
    if (az_turned < 0) begin
      norm_az = az_turned + angle_t'(AZ_TURN);
    end else if (az_turned >= angle_t'(AZ_TURN)) begin
      norm_az = az_turned - angle_t'(AZ_TURN);
    end else begin
      norm_az = az_turned;
    end
  end

  assign issue_valid = issuing_q;
  assign issue_el = EL_W'(norm_el);
  assign issue_az = AZ_W'(norm_az);
  assign issue_kind = win_second_q ? SEARCH_ZOOM2 : SEARCH_ZOOM1;
  assign issue_src = src_q;
  assign issue_last = !has_next;
  assign issue_pos_i = pos_i_q;
  assign issue_pos_j = pos_j_q;

  // Run the issue of one window at a time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issuing_q <= 1'b0;
      turn_q    <= '0;
    end else if (clr || start) begin
      issuing_q <= 1'b0;
      turn_q    <= '0;
    end else if (issuing_q) begin
      if (!has_next) begin
        issuing_q <= 1'b0;
      end
    end else if (pick_any) begin
      issuing_q <= 1'b1;
      turn_q    <= (pick == SRC_W'(MAX_SRC - 1)) ? '0 : pick + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!issuing_q && pick_any) begin
      src_q         <= pick;
      pos_i_q       <= first_i;
      pos_j_q       <= first_j;
      win_el_q      <= centre_el_q[pick];
      win_az_q      <= centre_az_q[pick];
      win_second_q  <= second_q[pick];
      win_scale_q   <= scale_q[pick];
      win_shift_i_q <= shift_i_q[pick];
      win_shift_j_q <= shift_j_q[pick];
      win_fresh_q   <= fresh_q[pick];
    end else if (issuing_q && has_next) begin
      pos_i_q <= next_i;
      pos_j_q <= next_j;
    end
  end

  // Step every candidate through its windows
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < MAX_SRC; c++) begin
        cand_q[c]       <= C_DONE;
        second_q[c]     <= 1'b0;
        walks_q[c]      <= '0;
        best_valid_q[c] <= 1'b0;
      end
    end else if (clr) begin
      for (int c = 0; c < MAX_SRC; c++) begin
        cand_q[c]       <= C_DONE;
        second_q[c]     <= 1'b0;
        walks_q[c]      <= '0;
        best_valid_q[c] <= 1'b0;
      end
    end else if (start) begin
      for (int c = 0; c < MAX_SRC; c++) begin
        cand_q[c]       <= (SRC_W'(c) < count) ? C_READY : C_DONE;
        second_q[c]     <= 1'b0;
        walks_q[c]      <= '0;
        best_valid_q[c] <= 1'b0;
      end
    end else begin
      for (int c = 0; c < MAX_SRC; c++) begin
        if (!issuing_q && pick_any && pick == SRC_W'(c)) begin
          cand_q[c] <= C_ISSUE;
        end
        if (issuing_q && !has_next && src_q == SRC_W'(c)) begin
          cand_q[c] <= C_WAIT;
        end
        if (cost_valid && cost_src == SRC_W'(c) &&
            (cost_kind == SEARCH_ZOOM1 || cost_kind == SEARCH_ZOOM2)) begin
          best_valid_q[c] <= 1'b1;
          if (cost_last) begin
            cand_q[c] <= C_DECIDE;
          end
        end
        if (cand_q[c] == C_DECIDE) begin
          if (!stop[c]) begin
            cand_q[c]  <= C_READY;
            walks_q[c] <= walks_q[c] + 1'b1;
          end else if (!second_q[c]) begin
            cand_q[c]       <= C_READY;
            second_q[c]     <= 1'b1;
            walks_q[c]      <= '0;
            best_valid_q[c] <= 1'b0;
          end else begin
            cand_q[c] <= C_DONE;
          end
        end
      end
    end
  end

  // Place the windows
  always_ff @(posedge clk) begin
    for (int c = 0; c < MAX_SRC; c++) begin
      if (start) begin
        centre_el_q[c] <= (start_el[c] > start_limit[c]) ? start_limit[c] : start_el[c];
        scale_q[c]     <= start_scale[c];
        centre_az_q[c] <= start_az[c];
        shift_i_q[c]   <= '0;
        shift_j_q[c]   <= '0;
        fresh_q[c]     <= 1'b1;
      end else if (cand_q[c] == C_DECIDE) begin
        if (!stop[c]) begin
          centre_el_q[c] <= next_el[c];
          centre_az_q[c] <= next_az[c];
          shift_i_q[c]   <= next_shift_i[c];
          shift_j_q[c]   <= next_shift_j[c];
          fresh_q[c]     <= 1'b0;
        end else if (!second_q[c]) begin
          centre_el_q[c] <= zoom2_el[c];
          centre_az_q[c] <= angle_t'(best_az_q[c]);
          shift_i_q[c]   <= '0;
          shift_j_q[c]   <= '0;
          fresh_q[c]     <= 1'b1;
        end
      end
    end
  end

  // Keep the first lowest cost, and move its position with the window
  always_ff @(posedge clk) begin
    for (int c = 0; c < MAX_SRC; c++) begin
      if (cost_valid && cost_src == SRC_W'(c) &&
          (cost_kind == SEARCH_ZOOM1 || cost_kind == SEARCH_ZOOM2)) begin
        if (!best_valid_q[c] || cost < best_cost_q[c]) begin
          best_cost_q[c] <= cost;
          best_el_q[c]   <= cost_el;
          best_az_q[c]   <= cost_az;
          best_i_q[c]    <= cost_pos_i;
          best_j_q[c]    <= cost_pos_j;
        end
      end else if (cand_q[c] == C_DECIDE && !stop[c]) begin
        best_i_q[c] <= PLACE_W'(shift_t'(best_i_q[c]) - next_shift_i[c]);
        best_j_q[c] <= PLACE_W'(shift_t'(best_j_q[c]) - next_shift_j[c]);
      end
    end
  end

  // Report the end of every zoom
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else if (clr || start) begin
      done_q <= 1'b0;
    end else begin
      done_q <= (cand_q[0] == C_DONE) && (cand_q[1] == C_DONE) && (cand_q[2] == C_DONE);
    end
  end

  assign done = done_q;

  always_comb begin
    for (int c = 0; c < MAX_SRC; c++) begin
      best_cost[c]  = best_cost_q[c];
      best_el[c]    = best_el_q[c];
      best_az[c]    = best_az_q[c];
      walk_count[c] = walks_q[c];
      zoom_second[c] = second_q[c];
    end
  end

endmodule
