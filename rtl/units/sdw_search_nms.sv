// Coarse grid non-maximum suppression

module sdw_search_nms
  import sdw_pkg::*;
#(
    localparam int unsigned ROW_W = 5,
    localparam int unsigned COL_W = 7,
    localparam int unsigned KEY_W = ROW_W + COL_W
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     clr,
    input  logic                     start,
    input  logic        [ ROW_W-1:0] rows,
    input  logic                     in_valid,
    input  logic                     in_zenith,
    input  logic signed [COST_W-1:0] in_cost      [      4],
    output logic                     done,
    output logic                     min_valid    [MAX_SRC],
    output logic        [ ROW_W-1:0] min_row      [MAX_SRC],
    output logic        [ COL_W-1:0] min_col      [MAX_SRC],
    output logic        [ COL_W-1:0] row1_best_col
);

  localparam int unsigned HALF = 60;
  localparam int unsigned STEPS = 30;
  localparam int unsigned STEP_W = 5;
  localparam int unsigned FILL_W = ROW_W + 1;
  localparam int unsigned CAND_N = 4;
  localparam int unsigned HALVES = 2;

  typedef logic signed [COST_W-1:0] cost_t;

  // Row buffers as two rotating halves each, packed so that synthesis keeps them as flops
  logic  [HALVES-1:0][HALF-1:0][COST_W-1:0] fill_q;
  logic  [HALVES-1:0][HALF-1:0][COST_W-1:0] below_q;
  logic  [HALVES-1:0][HALF-1:0][COST_W-1:0] centre_q;
  logic  [HALVES-1:0][HALF-1:0][COST_W-1:0] above_q;
  logic  [HALVES-1:0][HALF-1:0][COST_W-1:0] fill_next;

  logic                                     active_q;
  logic  [FILL_W-1:0]                       fill_row_q;
  logic  [STEP_W-1:0]                       step_q;
  logic  [ ROW_W-1:0]                       rows_q;
  logic                                     step;
  logic                                     step_last;
  logic                                     final_step;
  logic                                     flushing;
  logic                                     in_row;
  logic  [ COL_W-1:0]                       col_base_q;

  cost_t                                    zen_cost_q;
  logic                                     zen_min_q;
  logic                                     zen_below_all;

  logic                                     pass;
  logic  [ ROW_W-1:0]                       pass_row;
  logic                                     pass_has_below;
  logic                                     pass_zen_above;

  cost_t                                    win_above       [ HALVES] [4];
  cost_t                                    win_centre      [ HALVES] [4];
  cost_t                                    win_below       [ HALVES] [4];
  logic                                     is_min          [ HALVES] [2];

  logic                                     cand_valid_q    [ CAND_N];
  cost_t                                    cand_cost_q     [ CAND_N];
  logic  [ KEY_W-1:0]                       cand_key_q      [ CAND_N];
  logic                                     list_valid_q    [MAX_SRC];
  cost_t                                    list_cost_q     [MAX_SRC];
  logic  [ KEY_W-1:0]                       list_key_q      [MAX_SRC];
  logic                                     list_valid_next [MAX_SRC];
  cost_t                                    list_cost_next  [MAX_SRC];
  logic  [ KEY_W-1:0]                       list_key_next   [MAX_SRC];
  logic                                     cand_any;

  logic  [       1:0]                       finish_q;
  logic                                     done_q;

  logic                                     r1_valid_s1_q;
  cost_t                                    r1_cost_s1_q    [ CAND_N];
  logic  [ COL_W-1:0]                       r1_col_s1_q     [ CAND_N];
  logic                                     r1_valid_s2_q;
  cost_t                                    r1_cost_s2_q    [      2];
  logic  [ COL_W-1:0]                       r1_col_s2_q     [      2];
  logic                                     r1_valid_s3_q;
  cost_t                                    r1_cost_s3_q;
  logic  [ COL_W-1:0]                       r1_col_s3_q;
  logic                                     r1_best_valid_q;
  cost_t                                    r1_best_cost_q;
  logic  [ COL_W-1:0]                       r1_best_col_q;

  // Point x ahead of neighbour n, where a later neighbour loses ties
  function automatic logic ahead(input cost_t x, input cost_t n, input logic n_later);
    return n_later ? (x <= n) : (x < n);
  endfunction

  // Earlier of two row points, the lower column winning ties
  function automatic logic first_of(input cost_t a_cost, input logic [COL_W-1:0] a_col,
                                    input cost_t b_cost, input logic [COL_W-1:0] b_col);
    return (a_cost < b_cost) || (a_cost == b_cost && a_col < b_col);
  endfunction

  // Step the scan
  assign flushing = active_q && (fill_row_q > FILL_W'(rows_q));
  assign in_row = active_q && in_valid && !in_zenith && !flushing;
  assign step = in_row || flushing;
  assign step_last = step && (step_q == STEP_W'(STEPS - 1));
  assign final_step = step_last && (fill_row_q == FILL_W'(rows_q) + FILL_W'(2));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q   <= 1'b0;
      fill_row_q <= '0;
      step_q     <= '0;
      rows_q     <= '0;
      col_base_q <= '0;
      finish_q   <= '0;
      done_q     <= 1'b0;
    end else if (clr) begin
      active_q   <= 1'b0;
      fill_row_q <= '0;
      step_q     <= '0;
      rows_q     <= '0;
      col_base_q <= '0;
      finish_q   <= '0;
      done_q     <= 1'b0;
    end else if (start) begin
      active_q   <= 1'b1;
      fill_row_q <= FILL_W'(1);
      step_q     <= '0;
      rows_q     <= rows;
      col_base_q <= '0;
      finish_q   <= '0;
      done_q     <= 1'b0;
    end else begin
      if (step) begin
        step_q     <= step_last ? '0 : step_q + 1'b1;
        col_base_q <= step_last ? '0 : col_base_q + COL_W'(2);
      end
      if (step_last) begin
        fill_row_q <= fill_row_q + 1'b1;
      end
      finish_q <= {finish_q[0], final_step};
      if (final_step) begin
        active_q <= 1'b0;
      end
      if (finish_q[1]) begin
        done_q <= 1'b1;
      end
    end
  end

  // Shift new costs into the fill buffer
  always_comb begin
    for (int h = 0; h < HALVES; h++) begin
      for (int i = 0; i < HALF - 2; i++) begin
        fill_next[h][i] = fill_q[h][i+2];
      end
      fill_next[h][HALF-2] = in_cost[2*h];
      fill_next[h][HALF-1] = in_cost[2*h+1];
    end
  end

  // Rotate the stored rows and move them on at a row end
  always_ff @(posedge clk) begin
    if (step) begin
      for (int h = 0; h < HALVES; h++) begin
        for (int i = 0; i < HALF; i++) begin
          fill_q[h][i]   <= fill_next[h][i];
          below_q[h][i]  <= step_last ? fill_next[h][i] : below_q[h][(i+2)%HALF];
          centre_q[h][i] <= step_last ? below_q[h][(i+2)%HALF] : centre_q[h][(i+2)%HALF];
          above_q[h][i]  <= step_last ? centre_q[h][(i+2)%HALF] : above_q[h][(i+2)%HALF];
        end
      end
    end
  end

  // Track the zenith against row 1
  assign zen_below_all = (zen_cost_q <= in_cost[0]) && (zen_cost_q <= in_cost[1]) &&
      (zen_cost_q <= in_cost[2]) && (zen_cost_q <= in_cost[3]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zen_min_q <= 1'b0;
    end else if (clr || start) begin
      zen_min_q <= 1'b1;
    end else if (in_row && fill_row_q == FILL_W'(1)) begin
      zen_min_q <= zen_min_q && zen_below_all;
    end
  end

  always_ff @(posedge clk) begin
    if (active_q && in_valid && in_zenith) begin
      zen_cost_q <= in_cost[0];
    end
  end

  // Pick the centre row of the pass
  assign pass = step && (fill_row_q >= FILL_W'(3));
  assign pass_row = ROW_W'(fill_row_q - FILL_W'(2));
  assign pass_has_below = (fill_row_q - FILL_W'(1)) <= FILL_W'(rows_q);
  assign pass_zen_above = (pass_row == ROW_W'(1));

  // Take the window around the two points of each half. In the first and last step the outer
  // neighbour lies in the other half, because azimuth index 0 follows 119 and 60 follows 59.
  always_comb begin
    for (int h = 0; h < HALVES; h++) begin
      win_above[h][0]  = (step_q == '0) ? above_q[1-h][HALF-1] : above_q[h][HALF-1];
      win_centre[h][0] = (step_q == '0) ? centre_q[1-h][HALF-1] : centre_q[h][HALF-1];
      win_below[h][0]  = (step_q == '0) ? below_q[1-h][HALF-1] : below_q[h][HALF-1];
      for (int p = 0; p < 2; p++) begin
        win_above[h][p+1]  = above_q[h][p];
        win_centre[h][p+1] = centre_q[h][p];
        win_below[h][p+1]  = below_q[h][p];
      end
      win_above[h][3]  = (step_q == STEP_W'(STEPS - 1)) ? above_q[1-h][2] : above_q[h][2];
      win_centre[h][3] = (step_q == STEP_W'(STEPS - 1)) ? centre_q[1-h][2] : centre_q[h][2];
      win_below[h][3]  = (step_q == STEP_W'(STEPS - 1)) ? below_q[1-h][2] : below_q[h][2];
    end
  end

  // Test each point against its eight neighbours
  always_comb begin
    for (int h = 0; h < HALVES; h++) begin
      for (int p = 0; p < 2; p++) begin
        cost_t x;
        logic  left_later;
        logic  right_later;
        logic  upper;
        logic  lower;
        x = win_centre[h][p+1];
        left_later = (h == 0) && (p == 0) && (step_q == '0);
        right_later = !((h == 1) && (p == 1) && (step_q == STEP_W'(STEPS - 1)));
        upper = 1'b1;
        lower = 1'b1;
        for (int n = 0; n < 3; n++) begin
          upper = upper && ahead(x, pass_zen_above ? zen_cost_q : win_above[h][p+n], 1'b0);
          lower = lower && (!pass_has_below || ahead(x, win_below[h][p+n], 1'b1));
        end
        is_min[h][p] = upper && lower && ahead(x, win_centre[h][p], left_later) &&
            ahead(x, win_centre[h][p+2], right_later);
      end
    end
  end

  // Register candidates, the zenith at the end of row 1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < CAND_N; c++) begin
        cand_valid_q[c] <= 1'b0;
      end
    end else if (clr || start) begin
      for (int c = 0; c < CAND_N; c++) begin
        cand_valid_q[c] <= 1'b0;
      end
    end else begin
      for (int h = 0; h < HALVES; h++) begin
        for (int p = 0; p < 2; p++) begin
          cand_valid_q[2*h+p] <= pass && is_min[h][p];
        end
      end
      if (step_last && in_row && fill_row_q == FILL_W'(1)) begin
        cand_valid_q[0] <= zen_min_q && zen_below_all;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int h = 0; h < HALVES; h++) begin
      for (int p = 0; p < 2; p++) begin
        if (pass) begin
          cand_cost_q[2*h+p] <= win_centre[h][p+1];
          cand_key_q[2*h+p]  <= {pass_row, col_base_q + COL_W'(p + HALF * h)};
        end
      end
    end
    if (step_last && in_row && fill_row_q == FILL_W'(1)) begin
      cand_cost_q[0] <= zen_cost_q;
      cand_key_q[0]  <= '0;
    end
  end

  // Merge candidates into the three first minima
  assign cand_any = cand_valid_q[0] || cand_valid_q[1] || cand_valid_q[2] || cand_valid_q[3];

  sdw_search_rank #(
      .KEY_W (KEY_W),
      .LIST_N(MAX_SRC),
      .CAND_N(CAND_N)
  ) u_rank (
      .list_valid(list_valid_q),
      .list_cost (list_cost_q),
      .list_key  (list_key_q),
      .cand_valid(cand_valid_q),
      .cand_cost (cand_cost_q),
      .cand_key  (cand_key_q),
      .next_valid(list_valid_next),
      .next_cost (list_cost_next),
      .next_key  (list_key_next)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int m = 0; m < MAX_SRC; m++) begin
        list_valid_q[m] <= 1'b0;
      end
    end else if (clr || start) begin
      for (int m = 0; m < MAX_SRC; m++) begin
        list_valid_q[m] <= 1'b0;
      end
    end else if (cand_any) begin
      list_valid_q <= list_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    if (cand_any) begin
      list_cost_q <= list_cost_next;
      list_key_q  <= list_key_next;
    end
  end

  // Find the first point of row 1 for the zenith zoom
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_valid_s1_q   <= 1'b0;
      r1_valid_s2_q   <= 1'b0;
      r1_valid_s3_q   <= 1'b0;
      r1_best_valid_q <= 1'b0;
    end else if (clr || start) begin
      r1_valid_s1_q   <= 1'b0;
      r1_valid_s2_q   <= 1'b0;
      r1_valid_s3_q   <= 1'b0;
      r1_best_valid_q <= 1'b0;
    end else begin
      r1_valid_s1_q <= in_row && fill_row_q == FILL_W'(1);
      r1_valid_s2_q <= r1_valid_s1_q;
      r1_valid_s3_q <= r1_valid_s2_q;
      if (r1_valid_s3_q) begin
        r1_best_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_row && fill_row_q == FILL_W'(1)) begin
      for (int c = 0; c < CAND_N; c++) begin
        r1_cost_s1_q[c] <= in_cost[c];
        r1_col_s1_q[c]  <= col_base_q + COL_W'((c % 2) + HALF * (c / 2));
      end
    end
    if (r1_valid_s1_q) begin
      for (int g = 0; g < 2; g++) begin
        if (first_of(
                r1_cost_s1_q[2*g+1], r1_col_s1_q[2*g+1], r1_cost_s1_q[2*g], r1_col_s1_q[2*g]
            )) begin
          r1_cost_s2_q[g] <= r1_cost_s1_q[2*g+1];
          r1_col_s2_q[g]  <= r1_col_s1_q[2*g+1];
        end else begin
          r1_cost_s2_q[g] <= r1_cost_s1_q[2*g];
          r1_col_s2_q[g]  <= r1_col_s1_q[2*g];
        end
      end
    end
    if (r1_valid_s2_q) begin
      if (first_of(r1_cost_s2_q[1], r1_col_s2_q[1], r1_cost_s2_q[0], r1_col_s2_q[0])) begin
        r1_cost_s3_q <= r1_cost_s2_q[1];
        r1_col_s3_q  <= r1_col_s2_q[1];
      end else begin
        r1_cost_s3_q <= r1_cost_s2_q[0];
        r1_col_s3_q  <= r1_col_s2_q[0];
      end
    end
    if (r1_valid_s3_q) begin
      if (!r1_best_valid_q || first_of(
              r1_cost_s3_q, r1_col_s3_q, r1_best_cost_q, r1_best_col_q
          )) begin
        r1_best_cost_q <= r1_cost_s3_q;
        r1_best_col_q  <= r1_col_s3_q;
      end
    end
  end

  // Report the minima
  always_comb begin
    for (int m = 0; m < MAX_SRC; m++) begin
      min_valid[m] = list_valid_q[m];
      min_row[m]   = list_key_q[m][KEY_W-1-:ROW_W];
      min_col[m]   = list_key_q[m][COL_W-1:0];
    end
  end

  assign done = done_q;
  assign row1_best_col = r1_best_col_q;

endmodule
