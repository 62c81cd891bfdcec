// Track cover points

module sdw_track_cover
  import sdw_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            sched_all_abort,
    input logic                            work_busy,
    input logic                            finish,
    input sdw_track_state_e                track_state,
    input logic             [   SRC_W-1:0] best_peak,
    input logic                            valid,
    input logic                            addr_equal,
    input logic                            epoch_equal,
    input logic                            timeout,
    input logic                            rate_ok,
    input logic             [    TS_W-1:0] dt,
    input sdw_track_param_t                param,
    input logic                            angle_start,
    input logic                            w_negative,
    input logic                            rate_write,
    input logic                            sum_fits,
    input sdw_track_clear_t                clear,
    input logic                            epoch_wrap,
    input logic                            sweep,
    input logic             [N_TRACKS-1:0] track_valid,
    input logic             [N_TRACKS-1:0] track_used,
    input logic             [N_TRACKS-1:0] track_zero
);

  logic new_track;
  logic owned;
  logic clear_hit;

  assign new_track = finish && track_state == TRACK_NEW;
  assign owned = valid && addr_equal && epoch_equal && !timeout;

  always_comb begin
    clear_hit = 1'b0;
    for (int job = 0; job < N_JOBS; job++) begin
      if (clear.valid[job] && track_valid[clear.index[job]]) clear_hit = 1'b1;
    end
  end

  // New tracks by cause
  c_track_new_invalid :
  cover property (@(posedge clk) disable iff (!rst_n) new_track && !valid);

  c_track_new_address :
  cover property (@(posedge clk) disable iff (!rst_n) new_track && valid && !addr_equal);

  c_track_new_epoch :
  cover property (@(posedge clk) disable iff (!rst_n)
      new_track && valid && addr_equal && !epoch_equal);

  c_track_new_timeout :
  cover property (@(posedge clk) disable iff (!rst_n)
      new_track && valid && addr_equal && epoch_equal && timeout);

  c_track_new_misses :
  cover property (@(posedge clk) disable iff (!rst_n) new_track && owned);

  // Updates, coasting and association
  c_track_updated :
  cover property (@(posedge clk) disable iff (!rst_n) finish && track_state == TRACK_UPDATED);

  c_track_coasted :
  cover property (@(posedge clk) disable iff (!rst_n) finish && track_state == TRACK_COASTED);

  c_track_peak_1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      finish && track_state == TRACK_UPDATED && best_peak == SRC_W'(1));

  c_track_peak_2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      finish && track_state == TRACK_UPDATED && best_peak == SRC_W'(2));

  // Rate update and its limits
  c_track_rate_update :
  cover property (@(posedge clk) disable iff (!rst_n)
      finish && track_state == TRACK_UPDATED && rate_ok);

  c_track_rate_skip_dt_min :
  cover property (@(posedge clk) disable iff (!rst_n)
      finish && track_state == TRACK_UPDATED && dt != '0 && dt < TS_W'(param.dt_min));

  c_track_dt_zero :
  cover property (@(posedge clk) disable iff (!rst_n) finish && owned && dt == '0);

  c_track_horizon_clamp :
  cover property (@(posedge clk) disable iff (!rst_n) finish && owned && dt > TS_W'(param.horizon));

  c_track_w_clamp :
  cover property (@(posedge clk) disable iff (!rst_n) angle_start && w_negative);

  c_track_rate_saturation :
  cover property (@(posedge clk) disable iff (!rst_n) rate_write && !sum_fits);

  // Store maintenance
  c_track_abort_clear :
  cover property (@(posedge clk) disable iff (!rst_n) clear_hit);

  c_track_abort_in_work :
  cover property (@(posedge clk) disable iff (!rst_n) sched_all_abort && work_busy);

  c_track_wrap_clear :
  cover property (@(posedge clk) disable iff (!rst_n) epoch_wrap && |(track_valid & track_zero));

  c_track_sweep_clear :
  cover property (@(posedge clk) disable iff (!rst_n) sweep && |(track_valid & ~track_used));

endmodule

bind sdw_track sdw_track_cover u_sdw_track_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .sched_all_abort(sched_all_abort),
    .work_busy      (work_valid_q && work_update_q),
    .finish         (filter_finish),
    .track_state    (filter_fields.state),
    .best_peak      (filter_fields.peak),
    .valid          (u_filter.valid_q),
    .addr_equal     (u_filter.addr_equal_q),
    .epoch_equal    (u_filter.epoch_equal_q),
    .timeout        (u_filter.timeout_q),
    .rate_ok        (u_filter.rate_ok_q),
    .dt             (u_filter.dt_q),
    .param          (work_param_q),
    .angle_start    (u_filter.angle_start),
    .w_negative     (u_filter.w_negative),
    .rate_write     (u_filter.rate_write),
    .sum_fits       (u_filter.sum_fits),
    .clear          (sched_track_clear),
    .epoch_wrap     (cfg_track_epoch_wrap),
    .sweep          (u_store.sweep),
    .track_valid    (u_store.valid_q),
    .track_used     (u_store.used_q),
    .track_zero     (u_store.zero_q)
);
