// Drift checker

module sdw_drift_chk
  import sdw_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               sched_all_abort,
    input logic               ingest_drift_valid,
    input logic               drift_ingest_ready,
    input sdw_ing_smp_t       ingest_drift_smp,
    input logic               drift_cfg_cal_valid,
    input logic               drift_sched_evt_valid,
    input logic               drift_cov_valid,
    input logic               cov_drift_ready,
    input sdw_cal_smp_t       drift_cov_smp,
    input logic               cal_valid,
    input logic               fifo_in_ready,
    input logic               cal_in_valid,
    input logic               cal_eop,
    input logic               cal_out_eop,
    input logic               rx_take,
    input logic         [5:0] est_flight_q,
    input logic         [5:0] emit_flight_q
);

  logic [SW_IDX_W-1:0] ref_count_q;
  logic [SW_IDX_W-1:0] sw_count_q;
  logic [         2:0] evt_owed_q;
  logic [         2:0] evt_ahead_q;
  logic [         2:0] markers_q;

  // Check both streams
  sdw_stream_chk #(
      .W($bits(sdw_ing_smp_t))
  ) u_in_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .abort  (sched_all_abort),
      .valid  (ingest_drift_valid),
      .ready  (drift_ingest_ready),
      .payload(ingest_drift_smp)
  );

  sdw_stream_chk #(
      .W($bits(sdw_cal_smp_t))
  ) u_out_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .abort  (sched_all_abort),
      .valid  (drift_cov_valid),
      .ready  (cov_drift_ready),
      .payload(drift_cov_smp)
  );

  // Never push into a full output FIFO
  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) cal_valid |-> fifo_in_ready)
  else $error("drift output FIFO overflow");

  a_flight_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      est_flight_q <= 6'd32 && emit_flight_q <= 6'd32)
  else $error("in-flight count out of range");

  // Meet every calibration read with a sample at the multiplier
  a_cal_lands :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      drift_cfg_cal_valid, CAL_RD_LAT
  ) && !$past(
      sched_all_abort, 1
  ) && !$past(
      sched_all_abort, 2
  ) |-> cal_in_valid && !cal_eop)
  else $error("calibration word arrives without its sample");

  a_cal_requested :
  assert property (@(posedge clk) disable iff (!rst_n) cal_in_valid && !cal_eop |-> $past(
      drift_cfg_cal_valid, CAL_RD_LAT
  ))
  else $error("sample reaches the multiplier without a calibration read");

  // Follow the input order that ingest promises
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_count_q <= '0;
      sw_count_q  <= '0;
      evt_owed_q  <= '0;
      evt_ahead_q <= '0;
      markers_q   <= '0;
    end else if (sched_all_abort) begin
      ref_count_q <= '0;
      sw_count_q  <= '0;
      evt_owed_q  <= '0;
      evt_ahead_q <= '0;
      markers_q   <= '0;
    end else begin
      if (rx_take) begin
        if (ingest_drift_smp.eop) begin
          ref_count_q <= '0;
          sw_count_q  <= '0;
        end else if (ingest_drift_smp.ref_smp) begin
          ref_count_q <= ref_count_q + 1'b1;
        end else begin
          sw_count_q <= sw_count_q + 1'b1;
        end
      end
      evt_owed_q  <= evt_owed_q + 3'(rx_take && ingest_drift_smp.eop) - 3'(drift_sched_evt_valid);
      evt_ahead_q <= evt_ahead_q + 3'(drift_sched_evt_valid) - 3'(cal_valid && cal_out_eop);
      markers_q   <= markers_q + 3'(rx_take && ingest_drift_smp.eop) - 3'(cal_valid && cal_out_eop);
    end
  end

  a_index_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_take && !ingest_drift_smp.eop |-> ingest_drift_smp.index ==
      (ingest_drift_smp.ref_smp ? ref_count_q : sw_count_q))
  else $error("input sample index out of order");

  a_sample_limits :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_take && !ingest_drift_smp.eop |->
      (ingest_drift_smp.ref_smp ? (ref_count_q < SW_IDX_W'(N_REF)) && (sw_count_q == '0)
                                : (sw_count_q < SW_IDX_W'(N_ELEM * SNAP_MAX))))
  else $error("more samples than the buffers hold");

  // One event and one marker per job
  a_event_once :
  assert property (@(posedge clk) disable iff (!rst_n) drift_sched_evt_valid |-> evt_owed_q != '0)
  else $error("drift event without a job or twice for one job");

  a_marker_balance :
  assert property (@(posedge clk) disable iff (!rst_n) markers_q <= 3'd2)
  else $error("drift holds more than two markers");

  a_marker_after_event :
  assert property (@(posedge clk) disable iff (!rst_n) cal_valid && cal_out_eop |-> evt_ahead_q != '0)
  else $error("marker left before the drift event");

endmodule

bind sdw_drift sdw_drift_chk u_sdw_drift_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .sched_all_abort      (sched_all_abort),
    .ingest_drift_valid   (ingest_drift_valid),
    .drift_ingest_ready   (drift_ingest_ready),
    .ingest_drift_smp     (ingest_drift_smp),
    .drift_cfg_cal_valid  (drift_cfg_cal_valid),
    .drift_sched_evt_valid(drift_sched_evt_valid),
    .drift_cov_valid      (drift_cov_valid),
    .cov_drift_ready      (cov_drift_ready),
    .drift_cov_smp        (drift_cov_smp),
    .cal_valid            (cal_valid),
    .fifo_in_ready        (fifo_in_ready),
    .cal_in_valid         (cal_in_valid),
    .cal_eop              (cal_in_side.eop),
    .cal_out_eop          (cal_side.eop),
    .rx_take              (rx_take),
    .est_flight_q         (est_flight_q),
    .emit_flight_q        (emit_flight_q)
);
