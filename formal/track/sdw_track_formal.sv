// Track unit proof harness

module sdw_track_formal
  import sdw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                          sched_all_abort,
    input logic                          search_track_valid,
    input sdw_result_t                   search_track_result,
    input sdw_job_desc_t    [N_JOBS-1:0] sched_all_desc,
    input sdw_track_job_t   [N_JOBS-1:0] sched_track_job,
    input sdw_track_clear_t              sched_track_clear,
    input logic                          cfg_track_epoch_wrap,
    input logic                          wr_track_ready
);

  logic              track_search_ready;
  logic              track_wr_valid;
  sdw_track_result_t track_wr_result;

  // Start from reset
  logic              started_q = 1'b0;

  always @(posedge clk) started_q <= 1'b1;
  always @* if (!started_q) assume (!rst_n);

  sdw_track u_track (
      .clk                 (clk),
      .rst_n               (rst_n),
      .sched_all_abort     (sched_all_abort),
      .search_track_valid  (search_track_valid),
      .track_search_ready  (track_search_ready),
      .search_track_result (search_track_result),
      .sched_all_desc      (sched_all_desc),
      .sched_track_job     (sched_track_job),
      .sched_track_clear   (sched_track_clear),
      .cfg_track_epoch_wrap(cfg_track_epoch_wrap),
      .track_wr_valid      (track_wr_valid),
      .wr_track_ready      (wr_track_ready),
      .track_wr_result     (track_wr_result)
  );

  // Check the properties with the state they need
  sdw_track_prop u_prop (
      .clk                (clk),
      .rst_n              (rst_n),
      .sched_all_abort    (sched_all_abort),
      .search_track_valid (search_track_valid),
      .track_search_ready (track_search_ready),
      .search_track_result(search_track_result),
      .sched_track_job    (sched_track_job),
      .track_wr_valid     (track_wr_valid),
      .wr_track_ready     (wr_track_ready),
      .track_wr_result    (track_wr_result),
      .in_valid           (u_track.in_valid_q),
      .in_result          (u_track.in_result_q),
      .enter              (u_track.enter),
      .enter_update       (u_track.enter_update),
      .leave              (u_track.leave),
      .work_valid         (u_track.work_valid_q),
      .work_update        (u_track.work_update_q),
      .work_result        (u_track.work_result_q),
      .out_valid          (u_track.out_valid_q),
      .out_result         (u_track.out_result_q),
      .store_read         (u_track.store_read),
      .store_write        (u_track.store_write),
      .store_index        (u_track.work_index_q),
      .filter_state       (u_track.u_filter.state_q),
      .filter_peak        (u_track.u_filter.peak_q),
      .filter_axis        (u_track.u_filter.axis_q),
      .cordic_running     (u_track.u_filter.u_cordic.running_q),
      .cordic_iter        (u_track.u_filter.u_cordic.iter_q),
      .cordic_done        (u_track.u_filter.u_cordic.done_q),
      .mul_state          (u_track.u_filter.u_mul.state_q),
      .mul_done           (u_track.u_filter.u_mul.done_q)
  );

endmodule
