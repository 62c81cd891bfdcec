// Coarse grid and zoom search

module sdw_search
  import sdw_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             sched_all_abort,
    input  logic                             order_search_valid,
    output logic                             search_order_ready,
    input  sdw_subspace_t                    order_search_sub,
    input  sdw_job_desc_t  [     N_JOBS-1:0] sched_all_desc,
    input  sdw_bank_tab_t  [    N_BANKS-1:0] cfg_all_tab,
    output logic                             search_steer_load,
    output sdw_steer_job_t                   search_steer_job,
    output logic                             search_steer_clear,
    output logic           [STEER_LANES-1:0] search_steer_valid,
    output sdw_steer_req_t [STEER_LANES-1:0] search_steer_req,
    input  logic           [STEER_LANES-1:0] steer_search_valid,
    input  sdw_steer_vec_t [STEER_LANES-1:0] steer_search_vec,
    output logic                             search_wr_valid,
    input  logic                             wr_search_ready,
    output sdw_result_t                      search_wr_result
);

  localparam int unsigned ROW_W = 5;
  localparam int unsigned COL_W = 7;
  localparam int unsigned STEP_W = 6;
  localparam int unsigned ROWS_MAX = 30;
  localparam int unsigned STEPS = 60;
  localparam int unsigned GRID_DEG = 30;
  localparam int unsigned ZOOM_HALF = 3;
  localparam int unsigned ZOOM1_STEP = 5;
  localparam int unsigned ZOOM2_STEP = 1;
  localparam int unsigned ZENITH_ZOOM_EL = 15;
  localparam int unsigned ANG_W = 14;
  localparam int unsigned EL_MAX = 900;
  localparam int unsigned EL_MARGIN = 15;
  localparam logic [N_ELEM-1:0] SMOOTH_LANES = 16'b0000_1111_0001_1111;

  typedef enum logic [2:0] {
    S_IDLE   = 3'd0,
    S_SCAN   = 3'd1,
    S_NMS    = 3'd2,
    S_ZOOM   = 3'd3,
    S_SORT   = 3'd4,
    S_PICK   = 3'd5,
    S_RESULT = 3'd6
  } state_e;

  // Search's own field of a steer request
  typedef struct packed {
    sdw_search_kind_e          kind;
    logic [SRC_W-1:0]          src;
    logic                      last;
    logic                      second;
    logic [SEARCH_PLACE_W-1:0] pos_i;
    logic [SEARCH_PLACE_W-1:0] pos_j;
  } info_t;

  typedef logic signed [COST_W-1:0] cost_t;
  typedef logic signed [ANG_W-1:0] angle_t;

  state_e                                                          state_q;
  sdw_job_tag_t                                                    sub_tag_q;
  logic             [         SRC_W-1:0]                           sub_n_src_q;
  sdw_quality_t                                                    sub_quality_q;
  logic                                                            sub_smooth_q;
  logic                                                            sub_scale_q;
  logic             [       MAX_SRC-1:0][N_ELEM-1:0][SUBVEC_W-1:0] sub_vec_q;
  logic             [       MAX_SRC-1:0][N_ELEM-1:0][SUBVEC_W-1:0] sub_vec_lanes;
  logic             [         ROW_W-1:0]                           rows_q;
  logic             [         ROW_W-1:0]                           job_rows;
  logic             [     EL_STEP_W-1:0]                           job_el_steps;
  angle_t                                                          job_limit;
  angle_t                                                          limit_q          [SEARCH_LIMITS];
  logic                                                            accept;
  logic                                                            awake_q;

  // Coarse scan
  logic             [         ROW_W-1:0]                           scan_row_q;
  logic             [        STEP_W-1:0]                           scan_step_q;
  logic             [          EL_W-1:0]                           scan_el_q;
  logic             [          AZ_W-1:0]                           scan_az_q;
  logic                                                            scan_last;

  // Requests
  logic                                                            req_valid_q;
  sdw_steer_req_t                                                  req_q;

  // Costs
  sdw_steer_vec_t                                                  cost_vec;
  logic                                                            cost_valid;
  sdw_steer_req_t                                                  cost_point;
  cost_t                                                           cost_plus;
  cost_t                                                           cost_minus;
  info_t                                                           cost_info;
  cost_t                                                           pair_plus_q;
  cost_t                                                           pair_minus_q;

  // Minima
  logic                                                            nms_start;
  logic                                                            nms_in_valid;
  logic                                                            nms_in_zenith;
  cost_t                                                           nms_in_cost      [            4];
  logic                                                            nms_done;
  logic                                                            min_valid        [      MAX_SRC];
  logic             [         ROW_W-1:0]                           min_row          [      MAX_SRC];
  logic             [         COL_W-1:0]                           min_col          [      MAX_SRC];
  logic             [         COL_W-1:0]                           row1_best_col;
  logic             [         SRC_W-1:0]                           minima_found;
  logic             [         SRC_W-1:0]                           cand_n_q;

  // Zooms
  logic                                                            zoom_start;
  angle_t                                                          zoom_start_el    [      MAX_SRC];
  angle_t                                                          zoom_start_az    [      MAX_SRC];
  logic                                                            zoom_issue_valid;
  logic             [          EL_W-1:0]                           zoom_issue_el;
  logic             [          AZ_W-1:0]                           zoom_issue_az;
  sdw_search_kind_e                                                zoom_issue_kind;
  logic             [         SRC_W-1:0]                           zoom_issue_src;
  logic                                                            zoom_issue_last;
  logic             [SEARCH_PLACE_W-1:0]                           zoom_issue_pos_i;
  logic             [SEARCH_PLACE_W-1:0]                           zoom_issue_pos_j;
  logic                                                            zoom_done;
  cost_t                                                           best_cost        [      MAX_SRC];
  logic             [          EL_W-1:0]                           best_el          [      MAX_SRC];
  logic             [          AZ_W-1:0]                           best_az          [      MAX_SRC];
  logic             [ SEARCH_WALK_W-1:0]                           walk_count       [      MAX_SRC];
  logic                                                            zoom_second      [      MAX_SRC];

  // Result
  logic                                                            result_valid_q;
  sdw_result_t                                                     result_q;
  sdw_peak_t        [       MAX_SRC-1:0]                           sorted_peak;
  sdw_peak_t        [       MAX_SRC-1:0]                           sorted_q;
  logic             [       MAX_SRC-1:0]                           sorted_valid;
  logic             [       MAX_SRC-1:0]                           sorted_valid_q;
  logic             [         SRC_W-1:0]                           pick_n_src;
  sdw_peak_t        [       MAX_SRC-1:0]                           pick_peak;

  // Times thirty by shift and subtract
  function automatic angle_t times_grid(input logic [COL_W-1:0] index);
    return (angle_t'(index) <<< 5) - (angle_t'(index) <<< 1);
  endfunction

  // Hold the input off in the first cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awake_q <= 1'b0;
    end else begin
      awake_q <= 1'b1;
    end
  end

  // Accept a subspace
  assign search_order_ready = awake_q && (state_q == S_IDLE) && !sched_all_abort;
  assign accept = order_search_valid && search_order_ready;
  assign job_el_steps = cfg_all_tab[sched_all_desc[order_search_sub.tag.slot].bank].el_steps;

  always_comb begin
    if (job_el_steps == '0) begin
      job_rows = ROW_W'(1);
    end else if (job_el_steps > EL_STEP_W'(ROWS_MAX)) begin
      job_rows = ROW_W'(ROWS_MAX);
    end else begin
      job_rows = ROW_W'(job_el_steps);
    end
  end

  // Limit the zooms to the horizon or half a coarse step past the last row
  always_comb begin
    job_limit = times_grid(COL_W'(job_rows)) + angle_t'(EL_MARGIN);
    if (job_limit > angle_t'(EL_MAX)) begin
      job_limit = angle_t'(EL_MAX);
    end
  end

  assign search_steer_load = accept && (order_search_sub.n_src != '0);
  assign search_steer_job.slot = order_search_sub.tag.slot;
  assign search_steer_job.scale = order_search_sub.scale;
  assign search_steer_clear = sched_all_abort;

  // Keep the nine subarray lanes in smoothing mode
  always_comb begin
    sub_vec_lanes = order_search_sub.vec;
    for (int d = 0; d < MAX_SRC; d++) begin
      for (int k = 0; k < N_ELEM; k++) begin
        if (order_search_sub.smooth && !SMOOTH_LANES[k]) begin
          sub_vec_lanes[d][k] = '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      sub_tag_q                  <= order_search_sub.tag;
      sub_n_src_q                <= order_search_sub.n_src;
      sub_quality_q              <= order_search_sub.quality;
      sub_vec_q                  <= sub_vec_lanes;
      rows_q                     <= job_rows;
      limit_q[SEARCH_LIMIT_FINE] <= job_limit - angle_t'(ZOOM_HALF * ZOOM2_STEP);
    end
  end

  // Limit the zoom 1 centres of every elevation step
  always_ff @(posedge clk) begin
    for (int scale = 0; scale <= SEARCH_SCALE_MAX; scale++) begin
      if (accept) begin
        limit_q[scale] <= job_limit - (angle_t'(ZOOM_HALF * ZOOM1_STEP) <<< scale);
      end
    end
  end

  // Hold the job's mode for the lane clearing and the zoom 1 elevation factor
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sub_smooth_q <= 1'b0;
      sub_scale_q  <= 1'b0;
    end else if (accept) begin
      sub_smooth_q <= order_search_sub.smooth;
      sub_scale_q  <= order_search_sub.smooth && (order_search_sub.n_src >= SRC_W'(2));
    end
  end

  // Sequence the job
  assign scan_last = (scan_row_q == rows_q) && (scan_step_q == STEP_W'(STEPS - 1));

  always_comb begin
    minima_found = '0;
    for (int m = 0; m < MAX_SRC; m++) begin
      minima_found = minima_found + SRC_W'(min_valid[m]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q  <= S_IDLE;
      cand_n_q <= '0;
    end else if (sched_all_abort) begin
      state_q  <= S_IDLE;
      cand_n_q <= '0;
    end else begin
      unique case (state_q)
        S_IDLE: begin
          if (accept) begin
            state_q <= (order_search_sub.n_src == '0) ? S_RESULT : S_SCAN;
          end
        end
        S_SCAN: begin
          if (scan_last) begin
            state_q <= S_NMS;
          end
        end
        S_NMS: begin
          if (nms_done) begin
            state_q  <= S_ZOOM;
            cand_n_q <= minima_found;
          end
        end
        S_ZOOM: begin
          if (zoom_done) begin
            state_q <= S_SORT;
          end
        end
        S_SORT: begin
          state_q <= S_PICK;
        end
        S_PICK: begin
          state_q <= S_RESULT;
        end
        S_RESULT: begin
          if (wr_search_ready) begin
            state_q <= S_IDLE;
          end
        end
        default: begin
          state_q <= S_IDLE;
        end
      endcase
    end
  end

  // Walk the coarse grid
  always_ff @(posedge clk) begin
    if (accept) begin
      scan_row_q  <= ROW_W'(1);
      scan_step_q <= '0;
      scan_el_q   <= EL_W'(GRID_DEG);
      scan_az_q   <= '0;
    end else if (state_q == S_SCAN) begin
      if (scan_step_q == STEP_W'(STEPS - 1)) begin
        scan_row_q  <= scan_row_q + 1'b1;
        scan_step_q <= '0;
        scan_el_q   <= scan_el_q + EL_W'(GRID_DEG);
        scan_az_q   <= '0;
      end else begin
        scan_step_q <= scan_step_q + 1'b1;
        scan_az_q   <= scan_az_q + AZ_W'(GRID_DEG);
      end
    end
  end

  // Start the zooms from the minima, the zenith from the best point of row 1
  assign zoom_start = (state_q == S_NMS) && nms_done;

  always_comb begin
    for (int d = 0; d < MAX_SRC; d++) begin
      if (min_row[d] == '0) begin
        zoom_start_el[d] = angle_t'(ZENITH_ZOOM_EL);
        zoom_start_az[d] = times_grid(row1_best_col);
      end else begin
        zoom_start_el[d] = times_grid(COL_W'(min_row[d]));
        zoom_start_az[d] = times_grid(min_col[d]);
      end
    end
  end

  sdw_search_zoom u_zoom (
      .clk         (clk),
      .rst_n       (rst_n),
      .clr         (sched_all_abort || accept),
      .start       (zoom_start),
      .scale_enable(sub_scale_q),
      .count       (minima_found),
      .start_el    (zoom_start_el),
      .start_az    (zoom_start_az),
      .limit_el    (limit_q),
      .cost_valid  (cost_valid),
      .cost_kind   (cost_info.kind),
      .cost_src    (cost_info.src),
      .cost_last   (cost_info.last),
      .cost_pos_i  (cost_info.pos_i),
      .cost_pos_j  (cost_info.pos_j),
      .cost        (cost_plus),
      .cost_el     (cost_point.el),
      .cost_az     (cost_point.az),
      .issue_valid (zoom_issue_valid),
      .issue_el    (zoom_issue_el),
      .issue_az    (zoom_issue_az),
      .issue_kind  (zoom_issue_kind),
      .issue_src   (zoom_issue_src),
      .issue_last  (zoom_issue_last),
      .issue_pos_i (zoom_issue_pos_i),
      .issue_pos_j (zoom_issue_pos_j),
      .done        (zoom_done),
      .best_cost   (best_cost),
      .best_el     (best_el),
      .best_az     (best_az),
      .walk_count  (walk_count),
      .zoom_second (zoom_second)
  );

  // Drive the steer requests
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= '0;
    end else if (sched_all_abort) begin
      req_valid_q <= '0;
    end else if (accept) begin
      req_valid_q <= order_search_sub.n_src != '0;
    end else if (state_q == S_SCAN) begin
      req_valid_q <= 1'b1;
    end else begin
      req_valid_q <= zoom_issue_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      req_q.el <= '0;
      req_q.az <= '0;
      req_q.info <= STEER_INFO_W'(info_t
'{kind: SEARCH_ZENITH, src: '0, last: 1'b1, second: 1'b0, pos_i: '0, pos_j: '0}
      );
    end else if (state_q == S_SCAN) begin
      req_q.el <= scan_el_q;
      req_q.az <= scan_az_q;
      req_q.info <= STEER_INFO_W'(info_t
'{
          kind: SEARCH_ROW,
          src: '0,
          last: scan_step_q == STEP_W'(STEPS - 1),
          second: scan_step_q[0],
          pos_i: '0,
          pos_j: '0
      }
      );
    end else if (zoom_issue_valid) begin
      req_q.el <= zoom_issue_el;
      req_q.az <= zoom_issue_az;
      req_q.info <= STEER_INFO_W'(info_t
'{
          kind: zoom_issue_kind,
          src: zoom_issue_src,
          last: zoom_issue_last,
          second: 1'b0,
          pos_i: zoom_issue_pos_i,
          pos_j: zoom_issue_pos_j
      }
      );
    end
  end

  assign search_steer_valid = STEER_LANES'(req_valid_q);
  assign search_steer_req   = req_q;

  // Clear the unused steering lanes in smoothing mode. Steer already sends zeros there, but the
  // norm sums every lane, so one stray value would move every cost of the job.
  always_comb begin
    cost_vec = steer_search_vec[0];
    for (int k = SUB_HALF; k < N_HALF; k++) begin
      if (sub_smooth_q) begin
        cost_vec.sin_psi[k] = '0;
        if (k != SUB_CENTRE) begin
          cost_vec.cos_psi[k] = '0;
        end
      end
    end
  end

  // Cost the steering vector of both points of the pair
  sdw_search_cost u_cost (
      .clk           (clk),
      .rst_n         (rst_n),
      .clr           (sched_all_abort),
      .sub_vec       (sub_vec_q),
      .in_valid      (steer_search_valid[0]),
      .in_vec        (cost_vec),
      .out_valid     (cost_valid),
      .out_point     (cost_point),
      .out_cost_plus (cost_plus),
      .out_cost_minus(cost_minus)
  );

  assign cost_info = info_t'(cost_point.info);

  // Hold the costs of the even column until its odd neighbour arrives
  always_ff @(posedge clk) begin
    if (cost_valid && cost_info.kind == SEARCH_ROW && !cost_info.second) begin
      pair_plus_q  <= cost_plus;
      pair_minus_q <= cost_minus;
    end
  end

  // Suppress non-minima on the coarse grid
  assign nms_start = accept && (order_search_sub.n_src != '0);
  assign nms_in_valid = cost_valid && (cost_info.kind == SEARCH_ZENITH ||
                                       (cost_info.kind == SEARCH_ROW && cost_info.second));
  assign nms_in_zenith = cost_info.kind == SEARCH_ZENITH;
  assign nms_in_cost[0] = nms_in_zenith ? cost_plus : pair_plus_q;
  assign nms_in_cost[1] = cost_plus;
  assign nms_in_cost[2] = pair_minus_q;
  assign nms_in_cost[3] = cost_minus;

  sdw_search_nms u_nms (
      .clk          (clk),
      .rst_n        (rst_n),
      .clr          (sched_all_abort),
      .start        (nms_start),
      .rows         (job_rows),
      .in_valid     (nms_in_valid),
      .in_zenith    (nms_in_zenith),
      .in_cost      (nms_in_cost),
      .done         (nms_done),
      .min_valid    (min_valid),
      .min_row      (min_row),
      .min_col      (min_col),
      .row1_best_col(row1_best_col)
  );

  // Order the refined points by cost, the lower candidate rank first on ties
  always_comb begin
    logic [SRC_W-1:0] rank[MAX_SRC];
    for (int d = 0; d < MAX_SRC; d++) begin
      rank[d] = '0;
      for (int e = 0; e < MAX_SRC; e++) begin
        if (e != d && SRC_W'(e) < cand_n_q &&
            (best_cost[e] < best_cost[d] || (best_cost[e] == best_cost[d] && e < d))) begin
          rank[d] = rank[d] + 1'b1;
        end
      end
    end
    sorted_peak  = '0;
    sorted_valid = '0;
    for (int m = 0; m < MAX_SRC; m++) begin
      for (int d = 0; d < MAX_SRC; d++) begin
        if (SRC_W'(d) < cand_n_q && rank[d] == SRC_W'(m)) begin
          sorted_valid[m]     = 1'b1;
          sorted_peak[m].cost = best_cost[d];
          sorted_peak[m].el   = best_el[d];
          sorted_peak[m].az   = best_az[d];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == S_SORT) begin
      sorted_q       <= sorted_peak;
      sorted_valid_q <= sorted_valid;
    end
  end

  // Drop a point close to a better one
  sdw_search_pick u_pick (
      .valid(sorted_valid_q),
      .point(sorted_q),
      .n_max(sub_n_src_q),
      .n_src(pick_n_src),
      .peak (pick_peak)
  );

  // Hold the result until taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q <= 1'b0;
    end else if (sched_all_abort) begin
      result_valid_q <= 1'b0;
    end else if (accept && order_search_sub.n_src == '0) begin
      result_valid_q <= 1'b1;
    end else if (state_q == S_PICK) begin
      result_valid_q <= 1'b1;
    end else if (result_valid_q && wr_search_ready) begin
      result_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (accept && order_search_sub.n_src == '0) begin
      result_q.tag     <= order_search_sub.tag;
      result_q.n_src   <= '0;
      result_q.quality <= order_search_sub.quality;
      result_q.peak    <= '0;
    end else if (state_q == S_PICK) begin
      result_q.tag     <= sub_tag_q;
      result_q.n_src   <= pick_n_src;
      result_q.quality <= sub_quality_q;
      result_q.peak    <= pick_peak;
    end
  end

  assign search_wr_valid  = result_valid_q;
  assign search_wr_result = result_q;

endmodule
