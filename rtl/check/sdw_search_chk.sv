// Search and steer link assertions

module sdw_search_chk
  import sdw_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic                               sched_all_abort,
    input logic                               order_search_valid,
    input logic                               search_order_ready,
    input sdw_subspace_t                      order_search_sub,
    input logic                               search_steer_load,
    input logic                               search_steer_clear,
    input logic           [  STEER_LANES-1:0] search_steer_valid,
    input sdw_steer_req_t [  STEER_LANES-1:0] search_steer_req,
    input logic           [  STEER_LANES-1:0] steer_search_valid,
    input sdw_steer_vec_t [  STEER_LANES-1:0] steer_search_vec,
    input logic                               search_wr_valid,
    input logic                               wr_search_ready,
    input sdw_result_t                        search_wr_result,
    input logic                               nms_done,
    input logic                               nms_in_valid,
    input logic                               nms_in_zenith,
    input logic                               cost_valid,
    input logic                               sub_smooth_q,
    input sdw_steer_vec_t                     cost_vec,
    input logic           [SEARCH_WALK_W-1:0] walk_count        [      MAX_SRC],
    input logic                               zoom_second       [      MAX_SRC],
    input logic signed    [             13:0] limit_q           [SEARCH_LIMITS]
);

  localparam int unsigned STEER_LAT = 13;
  localparam int unsigned AZ_LIMIT = 3600;
  localparam int unsigned EL_LIMIT = 900;
  localparam logic [N_ELEM-1:0] SMOOTH_LANES = 16'b0000_1111_0001_1111;
  localparam logic [STEER_W-1:0] SMOOTH_CENTRE = STEER_W'(92682);

  logic           [STEER_LANES-1:0] sent_q         [STEER_LAT];
  sdw_steer_req_t                   sent_point_q   [STEER_LAT];
  logic                             in_flight;
  logic                             busy_q;
  int unsigned                      busy_cycles_q;
  sdw_job_tag_t                     job_tag_q;
  logic           [      SRC_W-1:0] job_src_q;
  logic                             job_smooth_q;
  logic                             sub_lanes_ok;
  logic           [STEER_LANES-1:0] steer_lanes_ok;

  // Two peaks within the separation of the result rule
  function automatic logic close(input sdw_peak_t first, input sdw_peak_t second);
    int el_gap;
    int az_gap;
    el_gap = int'(first.el) - int'(second.el);
    el_gap = (el_gap < 0) ? -el_gap : el_gap;
    az_gap = int'(first.az) - int'(second.az);
    az_gap = (az_gap < 0) ? -az_gap : az_gap;
    return (el_gap <= int'(SEARCH_SEP)) &&
        (az_gap <= int'(SEARCH_SEP) || az_gap >= int'(AZ_LIMIT - SEARCH_SEP) ||
         (first.el <= EL_W'(SEARCH_SEP) && second.el <= EL_W'(SEARCH_SEP)));
  endfunction

  // Track the job between subspace and result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q        <= 1'b0;
      busy_cycles_q <= 0;
      job_tag_q     <= '0;
      job_src_q     <= '0;
      job_smooth_q  <= 1'b0;
    end else if (sched_all_abort) begin
      busy_q        <= 1'b0;
      busy_cycles_q <= 0;
    end else if (order_search_valid && search_order_ready) begin
      busy_q        <= 1'b1;
      busy_cycles_q <= 0;
      job_tag_q     <= order_search_sub.tag;
      job_src_q     <= order_search_sub.n_src;
      job_smooth_q  <= order_search_sub.smooth;
    end else if (search_wr_valid) begin
      busy_q <= 1'b0;
    end else if (busy_q) begin
      busy_cycles_q <= busy_cycles_q + 1;
    end
  end

  // Delay the requests by the steer latency
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < STEER_LAT; s++) begin
        sent_q[s] <= '0;
      end
    end else if (search_steer_clear) begin
      for (int s = 0; s < STEER_LAT; s++) begin
        sent_q[s] <= '0;
      end
    end else begin
      sent_q[0] <= search_steer_valid;
      for (int s = 1; s < STEER_LAT; s++) begin
        sent_q[s] <= sent_q[s-1];
      end
    end
  end

  always_comb begin
    in_flight = 1'b0;
    for (int s = 0; s < STEER_LAT; s++) begin
      in_flight = in_flight || (sent_q[s] != '0);
    end
  end

  always_ff @(posedge clk) begin
    sent_point_q[0] <= search_steer_req[0];
    for (int s = 1; s < STEER_LAT; s++) begin
      sent_point_q[s] <= sent_point_q[s-1];
    end
  end

  // Input stream holds until taken
  a_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      order_search_valid && !search_order_ready && !sched_all_abort |=>
      order_search_valid && $stable(
      order_search_sub
  ));

  // Result holds until taken
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      search_wr_valid && !wr_search_ready && !sched_all_abort |=>
      search_wr_valid && $stable(
      search_wr_result
  ));

  // Result belongs to the job taken
  a_result_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      search_wr_valid |-> search_wr_result.tag == job_tag_q &&
      search_wr_result.n_src <= job_src_q);

  // Peaks lie on the grid of directions, unused peaks are zero
  for (genvar m = 0; m < MAX_SRC; m++) begin : g_peak
    a_peak_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        search_wr_valid |-> search_wr_result.peak[m].az < AZ_W'(AZ_LIMIT) &&
        search_wr_result.peak[m].el <= EL_W'(EL_LIMIT));

    a_peak_unused :
    assert property (@(posedge clk) disable iff (!rst_n)
        search_wr_valid && SRC_W'(m) >= search_wr_result.n_src |->
        search_wr_result.peak[m] == '0);
  end

  // Requests lie on the grid of directions
  for (genvar lane = 0; lane < STEER_LANES; lane++) begin : g_request
    a_request_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        search_steer_valid[lane] |-> search_steer_req[lane].az < AZ_W'(AZ_LIMIT) &&
        search_steer_req[lane].el <= EL_W'(EL_LIMIT));

    // Vectors return after the fixed latency
    a_steer_latency :
    assert property (@(posedge clk) disable iff (!rst_n)
        steer_search_valid[lane] == sent_q[STEER_LAT-1][lane]);
  end

  a_steer_point :
  assert property (@(posedge clk) disable iff (!rst_n)
      steer_search_valid[0] |->
      steer_search_vec[0].point == sent_point_q[STEER_LAT-1]);

  // Row costs reach the suppression in pairs of columns, one cycle apart
  a_row_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      nms_in_valid && !nms_in_zenith |-> cost_valid && $past(
      cost_valid
  ) && !$past(
      nms_in_valid
  ));

  // No load while points are in flight
  a_load_idle :
  assert property (@(posedge clk) disable iff (!rst_n) search_steer_load |-> !in_flight);

  // Zooms start after the minima are known
  a_zoom_after_nms :
  assert property (@(posedge clk) disable iff (!rst_n)
      search_steer_valid[0] && search_steer_req[0].info[STEER_INFO_W-1] |-> nms_done);

  // Smoothing mode uses the nine subarray lanes only
  always_comb begin
    sub_lanes_ok = 1'b1;
    for (int d = 0; d < MAX_SRC; d++) begin
      for (int k = 0; k < N_ELEM; k++) begin
        if (!SMOOTH_LANES[k] && order_search_sub.vec[d][k] != '0) begin
          sub_lanes_ok = 1'b0;
        end
      end
    end
  end

  a_smooth_sub_lanes :
  assert property (@(posedge clk) disable iff (!rst_n)
      order_search_valid && search_order_ready && order_search_sub.smooth |-> sub_lanes_ok);

  always_comb begin
    for (int lane = 0; lane < STEER_LANES; lane++) begin
      steer_lanes_ok[lane] = steer_search_vec[lane].cos_psi[SUB_CENTRE] == SMOOTH_CENTRE;
      for (int k = 0; k < N_HALF; k++) begin
        if (k >= SUB_HALF && k != SUB_CENTRE && steer_search_vec[lane].cos_psi[k] != '0) begin
          steer_lanes_ok[lane] = 1'b0;
        end
        if (k >= SUB_HALF && steer_search_vec[lane].sin_psi[k] != '0) begin
          steer_lanes_ok[lane] = 1'b0;
        end
      end
    end
  end

  // The pair trick needs the centre entry in a cos lane
  for (genvar lane = 0; lane < STEER_LANES; lane++) begin : g_smooth
    a_smooth_steer_lanes :
    assert property (@(posedge clk) disable iff (!rst_n)
        steer_search_valid[lane] && busy_q && job_smooth_q |-> steer_lanes_ok[lane]);
  end

  // Unused steering lanes are cleared before the cost in smoothing mode
  for (genvar k = SUB_HALF; k < N_HALF; k++) begin : g_cleared
    a_smooth_cleared :
    assert property (@(posedge clk) disable iff (!rst_n)
        sub_smooth_q |-> cost_vec.sin_psi[k] == '0 &&
        (k == SUB_CENTRE || cost_vec.cos_psi[k] == '0));
  end

  // Re-centring stays within its bound in each zoom
  for (genvar c = 0; c < MAX_SRC; c++) begin : g_walk
    a_walk_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        walk_count[c] <= (zoom_second[c] ? SEARCH_WALK_W'(SEARCH_WALK_2) :
                                           SEARCH_WALK_W'(SEARCH_WALK_1)));
  end

  // No zoom point lies past the elevation limit of the job's grid
  a_zoom_el_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      search_steer_valid[0] && search_steer_req[0].info[STEER_INFO_W-1] |->
      $signed(
      {1'b0, search_steer_req[0].el}
  ) <= limit_q[SEARCH_LIMIT_FINE] + 14'sd3);

  // Kept peaks are pairwise apart
  for (genvar m = 1; m < MAX_SRC; m++) begin : g_apart
    for (genvar n = 0; n < m; n++) begin : g_pair
      a_peaks_apart :
      assert property (@(posedge clk) disable iff (!rst_n)
          search_wr_valid && SRC_W'(m) < search_wr_result.n_src |->
          !close(
          search_wr_result.peak[m], search_wr_result.peak[n]
      ));
    end
  end

  // Cycle bound
  a_budget :
  assert property (@(posedge clk) disable iff (!rst_n) busy_cycles_q <= SEARCH_CYCLES_MAX);

endmodule

bind sdw_search sdw_search_chk u_search_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .sched_all_abort   (sched_all_abort),
    .order_search_valid(order_search_valid),
    .search_order_ready(search_order_ready),
    .order_search_sub  (order_search_sub),
    .search_steer_load (search_steer_load),
    .search_steer_clear(search_steer_clear),
    .search_steer_valid(search_steer_valid),
    .search_steer_req  (search_steer_req),
    .steer_search_valid(steer_search_valid),
    .steer_search_vec  (steer_search_vec),
    .search_wr_valid   (search_wr_valid),
    .wr_search_ready   (wr_search_ready),
    .search_wr_result  (search_wr_result),
    .nms_done          (nms_done),
    .nms_in_valid      (nms_in_valid),
    .nms_in_zenith     (nms_in_zenith),
    .cost_valid        (cost_valid),
    .sub_smooth_q      (sub_smooth_q),
    .cost_vec          (cost_vec),
    .walk_count        (walk_count),
    .zoom_second       (zoom_second),
    .limit_q           (limit_q)
);
