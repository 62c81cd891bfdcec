// Order assertions

module sdw_order_chk
  import sdw_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         sched_all_abort,
    input logic                         jac_order_valid,
    input logic                         order_jac_ready,
    input sdw_eig_beat_t                jac_order_beat,
    input logic                         order_search_valid,
    input logic                         search_order_ready,
    input sdw_subspace_t                order_search_sub,
    input logic          [  ELEM_W-1:0] beat_q,
    input logic          [  N_ELEM-1:0] lam_valid_q,
    input logic          [EIGVAL_W-2:0] lam_q             [N_ELEM],
    input logic                         push_valid_q,
    input logic                         push_ready,
    input logic          [         1:0] out_count,
    input logic                         smooth_q,
    input logic          [ SCALE_W-1:0] spread_q,
    input logic                         count_done,
    input logic          [   SRC_W-1:0] count_d,
    input logic          [   SRC_W-1:0] count_n_src
);

  localparam int unsigned BUDGET = 100;

  sdw_job_tag_t job_tag_q;
  int unsigned  busy_cycles_q;

  // Hold the first tag of the job
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_tag_q <= '0;
    end else if (jac_order_valid && order_jac_ready && beat_q == '0) begin
      job_tag_q <= jac_order_beat.tag;
    end
  end

  // Count cycles from the last beat to the output buffer, output stalls excluded
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_cycles_q <= 0;
    end else if (sched_all_abort || (push_valid_q && push_ready)) begin
      busy_cycles_q <= 0;
    end else if (!order_jac_ready && !(push_valid_q && !push_ready)) begin
      busy_cycles_q <= busy_cycles_q + 1;
    end
  end

  // Input stream holds until taken
  a_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      jac_order_valid && !order_jac_ready && !sched_all_abort |=>
      jac_order_valid && $stable(
      jac_order_beat
  ));

  // Output stream holds until taken
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      order_search_valid && !search_order_ready && !sched_all_abort |=>
      order_search_valid && $stable(
      order_search_sub
  ));

  // Last flag on the sixteenth beat only
  a_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      jac_order_valid && order_jac_ready |->
      jac_order_beat.last == (beat_q == ELEM_W'(N_ELEM - 1)));

  // One tag through a job
  a_same_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      jac_order_valid && order_jac_ready && beat_q != '0 |-> jac_order_beat.tag == job_tag_q);

  // Sorted list stays descending and packed at the front
  for (genvar i = 1; i < N_ELEM; i++) begin : g_sorted
    a_packed :
    assert property (@(posedge clk) disable iff (!rst_n) lam_valid_q[i] |-> lam_valid_q[i-1]);

    a_descending :
    assert property (@(posedge clk) disable iff (!rst_n) lam_valid_q[i] |-> lam_q[i-1] >= lam_q[i]);
  end

  // Unused sources carry zero vectors
  for (genvar d = 0; d < MAX_SRC; d++) begin : g_unused_src
    a_zero_vec :
    assert property (@(posedge clk) disable iff (!rst_n)
        order_search_valid && SRC_W'(d) >= order_search_sub.n_src |->
        order_search_sub.vec[d] == '0);
  end

  // Smoothing mode keeps to the subarray lanes
  for (genvar d = 0; d < MAX_SRC; d++) begin : g_smooth_src
    for (genvar k = 0; k < N_ELEM; k++) begin : g_lane
      if (!((k <= SUB_CENTRE) || (k >= N_HALF && k < N_HALF + SUB_HALF))) begin : g_off
        a_smooth_lane_zero :
        assert property (@(posedge clk) disable iff (!rst_n)
            order_search_valid && order_search_sub.smooth |-> order_search_sub.vec[d][k] == '0);
      end
    end
  end

  // Mode holds while the job is counted
  a_smooth_held :
  assert property (@(posedge clk) disable iff (!rst_n) !order_jac_ready |=> $stable(smooth_q));

  // Spread limit never raises the count
  a_spread_lowers :
  assert property (@(posedge clk) disable iff (!rst_n) count_done |-> count_n_src <= count_d);

  // No limit without spread
  a_spread_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_done && spread_q == '0 |-> count_n_src == count_d);

  // Output buffer never past two payloads
  a_buffer_depth :
  assert property (@(posedge clk) disable iff (!rst_n) out_count <= 2'd2);

  // Cycle budget
  a_budget :
  assert property (@(posedge clk) disable iff (!rst_n) busy_cycles_q <= BUDGET);

endmodule

bind sdw_order sdw_order_chk u_order_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .sched_all_abort   (sched_all_abort),
    .jac_order_valid   (jac_order_valid),
    .order_jac_ready   (order_jac_ready),
    .jac_order_beat    (jac_order_beat),
    .order_search_valid(order_search_valid),
    .search_order_ready(search_order_ready),
    .order_search_sub  (order_search_sub),
    .beat_q            (beat_q),
    .lam_valid_q       (lam_valid_q),
    .lam_q             (lam_q),
    .push_valid_q      (push_valid_q),
    .push_ready        (push_ready),
    .out_count         (out_count),
    .smooth_q          (smooth_q),
    .spread_q          (spread_q),
    .count_done        (count_done),
    .count_d           (u_count.d_q),
    .count_n_src       (count_n_src)
);
