// Drift checker

module sdw_drift_chk
  import sdw_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        sched_all_abort,
    input logic                        ingest_drift_valid,
    input logic                        drift_ingest_ready,
    input sdw_ing_smp_t                ingest_drift_smp,
    input logic                        drift_cfg_cal_valid,
    input sdw_cal_req_t                drift_cfg_cal_req,
    input logic                        drift_sched_evt_valid,
    input sdw_drift_evt_t              drift_sched_evt,
    input logic                        drift_cov_valid,
    input logic                        cov_drift_ready,
    input sdw_cal_smp_t                drift_cov_smp,
    input logic                        cal_valid,
    input logic                        fifo_in_ready,
    input sdw_cal_smp_t                fifo_in,
    input logic                        cal_in_valid,
    input logic                        cal_eop,
    input logic           [PORT_W-1:0] cal_in_port,
    input logic                        cal_out_eop,
    input logic                        rx_take,
    input logic                        in_dual,
    input logic                        job_dual,
    input logic                        estimate_start,
    input logic           [SNAP_W-1:0] whole_sweeps,
    input logic                        pairs_found,
    input logic           [       5:0] est_flight_q,
    input logic           [       5:0] emit_flight_q
);

  localparam int unsigned DEPTH = N_ELEM * SNAP_MAX;
  localparam int unsigned EMIT_W = SW_IDX_W + 1;
  localparam logic signed [IQ_W-1:0] FULL_POS = (1 <<< (IQ_W - 1)) - 1;
  localparam logic signed [IQ_W-1:0] FULL_NEG = -FULL_POS;

  logic [SW_IDX_W-1:0] ref_count_q;
  logic [SW_IDX_W-1:0] sw_count_q;
  logic [         2:0] evt_owed_q;
  logic [         2:0] evt_ahead_q;
  logic [         2:0] markers_q;

  // Ports of the received jobs, one table for each of the two jobs drift can hold
  logic [  PORT_W-1:0] port_q         [2] [DEPTH];
  logic [  SNAP_W-1:0] snaps_q        [2];
  logic                rx_side_q;
  logic                out_side_q;
  logic [  EMIT_W-1:0] out_count_q;
  logic                job_first_q;
  logic                estimated_q;
  logic                prev_dual_q;
  logic                seen_job_q;
  logic [         5:0] pol_turns_q;
  logic                order_change_q;
  logic                sat_late_q;

  logic [  PORT_W-1:0] in_port;
  logic [  EMIT_W-1:0] sweep_len;
  logic                in_full;
  logic                marker_in;
  logic [  SNAP_W-1:0] marker_sweeps;
  logic [  EMIT_W-1:0] emit_expected;

  assign in_port = {ingest_drift_smp.pol, ingest_drift_smp.elem};
  assign sweep_len = job_dual ? EMIT_W'(SWEEP_DUAL) : EMIT_W'(SWEEP_SINGLE);
  assign in_full = (ingest_drift_smp.i >= FULL_POS) || (ingest_drift_smp.i <= FULL_NEG) ||
                   (ingest_drift_smp.q >= FULL_POS) || (ingest_drift_smp.q <= FULL_NEG);
  assign marker_in = rx_take && ingest_drift_smp.eop;
  assign marker_sweeps = in_dual ? (ingest_drift_smp.n_snap >> 1) : ingest_drift_smp.n_snap;
  assign emit_expected = (fifo_in.err == ST_OK) ? EMIT_W'({snaps_q[out_side_q], 4'b0}) : '0;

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

  // Read the calibration of the sample's own port
  a_cal_port :
  assert property (@(posedge clk) disable iff (!rst_n) cal_in_valid && !cal_eop |-> $past(
      drift_cfg_cal_req.addr[CAL_ADDR_W-1], CAL_RD_LAT
  ) == cal_in_port[PORT_W-1] && $past(
      drift_cfg_cal_req.addr[ELEM_W-1:0], CAL_RD_LAT
  ) == cal_in_port[ELEM_W-1:0])
  else $error("calibration read of another port");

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
      evt_owed_q  <= evt_owed_q + 3'(marker_in) - 3'(drift_sched_evt_valid);
      evt_ahead_q <= evt_ahead_q + 3'(drift_sched_evt_valid) - 3'(cal_valid && cal_out_eop);
      markers_q   <= markers_q + 3'(marker_in) - 3'(cal_valid && cal_out_eop);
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
                                : (sw_count_q < SW_IDX_W'(DEPTH))))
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

  // Note each job's ports as received and follow its beats into the FIFO
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_side_q   <= 1'b0;
      out_side_q  <= 1'b0;
      out_count_q <= '0;
      job_first_q <= 1'b1;
      estimated_q <= 1'b0;
    end else if (sched_all_abort) begin
      rx_side_q   <= 1'b0;
      out_side_q  <= 1'b0;
      out_count_q <= '0;
      job_first_q <= 1'b1;
      estimated_q <= 1'b0;
    end else begin
      if (rx_take) begin
        job_first_q <= ingest_drift_smp.eop;
      end
      if (marker_in) begin
        rx_side_q   <= !rx_side_q;
        estimated_q <= 1'b0;
      end
      if (estimate_start) begin
        estimated_q <= 1'b1;
      end
      if (cal_valid && cal_out_eop) begin
        out_side_q  <= !out_side_q;
        out_count_q <= '0;
      end else if (cal_valid) begin
        out_count_q <= out_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rx_take && !ingest_drift_smp.eop && !ingest_drift_smp.ref_smp) begin
      port_q[rx_side_q][sw_count_q[$clog2(DEPTH)-1:0]] <= in_port;
    end
    if (marker_in) begin
      snaps_q[rx_side_q] <= ingest_drift_smp.n_snap;
    end
  end

  // Keep the job's mode from its first beat, which is a reference sample
  a_first_is_reference :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_take && job_first_q && !ingest_drift_smp.eop |-> ingest_drift_smp.ref_smp)
  else $error("job starts with a switched sample");

  a_mode_steady :
  assert property (@(posedge clk) disable iff (!rst_n) rx_take && !job_first_q |-> in_dual == job_dual)
  else $error("job changes mode while received");

  a_single_pol :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_take && !ingest_drift_smp.eop && !in_dual |-> !ingest_drift_smp.pol)
  else $error("polarization 1 sample in a single bank");

  // Pass on exactly the beats of whole sweeps, in slot order and with their ports
  a_emit_port :
  assert property (@(posedge clk) disable iff (!rst_n) cal_valid && !cal_out_eop |->
      out_count_q < EMIT_W'({snaps_q[out_side_q], 4'b0}) &&
      {fifo_in.pol, fifo_in.elem} == port_q[out_side_q][out_count_q[$clog2(
      DEPTH
  )-1:0]])
  else $error("output beat beyond the whole sweeps or of another port");

  a_emit_count :
  assert property (@(posedge clk) disable iff (!rst_n) cal_valid && cal_out_eop |->
      out_count_q == emit_expected)
  else $error("output beats of a job are not 16 * N_SNAP");

  // Flag the reference position only from an estimate
  a_ref_outside_estimate :
  assert property (@(posedge clk) disable iff (!rst_n)
      drift_sched_evt_valid && drift_sched_evt.ref_outside |-> estimated_q)
  else $error("ref_outside set without an estimate");

  // Describe each job for the cover points
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_dual_q    <= 1'b0;
      seen_job_q     <= 1'b0;
      pol_turns_q    <= '0;
      order_change_q <= 1'b0;
      sat_late_q     <= 1'b0;
    end else if (sched_all_abort) begin
      pol_turns_q    <= '0;
      order_change_q <= 1'b0;
      sat_late_q     <= 1'b0;
    end else if (rx_take) begin
      if (ingest_drift_smp.eop) begin
        prev_dual_q    <= in_dual;
        seen_job_q     <= 1'b1;
        pol_turns_q    <= '0;
        order_change_q <= 1'b0;
        sat_late_q     <= 1'b0;
      end else if (!ingest_drift_smp.ref_smp) begin
        if (EMIT_W'(sw_count_q) > 0 && EMIT_W'(sw_count_q) < sweep_len &&
            ingest_drift_smp.pol != port_q[rx_side_q][sw_count_q[$clog2(
                DEPTH
            )-1:0]-1'b1][PORT_W-1]) begin
          pol_turns_q <= pol_turns_q + 1'b1;
        end
        if (EMIT_W'(sw_count_q) >= sweep_len && in_port != port_q[rx_side_q][sw_count_q[$clog2(
                DEPTH
            )-1:0]-sweep_len[$clog2(
                DEPTH
            )-1:0]]) begin
          order_change_q <= 1'b1;
        end
        if (EMIT_W'(sw_count_q) >= sweep_len && in_full) begin
          sat_late_q <= 1'b1;
        end
      end
    end
  end

  // Dual sweep orders: polarization blocks, alternating feeds, others, and orders that change
  c_dual_blocks :
  cover property (@(posedge clk) disable iff (!rst_n)
      marker_in && in_dual && marker_sweeps != '0 && pol_turns_q == 6'd1);

  c_dual_alternating :
  cover property (@(posedge clk) disable iff (!rst_n)
      marker_in && in_dual && marker_sweeps != '0 && pol_turns_q == 6'(SWEEP_DUAL - 1));

  c_dual_mixed :
  cover property (@(posedge clk) disable iff (!rst_n)
      marker_in && in_dual && marker_sweeps != '0 && pol_turns_q > 6'd1 &&
      pol_turns_q < 6'(SWEEP_DUAL - 1));

  c_dual_order_change :
  cover property (@(posedge clk) disable iff (!rst_n)
      marker_in && in_dual && marker_sweeps == SNAP_W'(2) && order_change_q);

  c_dual_two_sweeps :
  cover property (@(posedge clk) disable iff (!rst_n)
      marker_in && in_dual && marker_sweeps == SNAP_W'(2) && ingest_drift_smp.err == ST_OK);

  // Pairs into the trailing sweep
  c_trailing_pairs_single :
  cover property (@(posedge clk) disable iff (!rst_n)
      estimate_start && !job_dual && whole_sweeps == SNAP_W'(1) && pairs_found);

  c_trailing_pairs_dual :
  cover property (@(posedge clk) disable iff (!rst_n)
      estimate_start && job_dual && whole_sweeps == SNAP_W'(1) && pairs_found);

  c_trailing_saturated :
  cover property (@(posedge clk) disable iff (!rst_n)
      marker_in && marker_sweeps == SNAP_W'(1) && sat_late_q && ingest_drift_smp.err == ST_OK);

  // Reference position outside its band
  c_ref_outside :
  cover property (@(posedge clk) disable iff (!rst_n)
      drift_sched_evt_valid && drift_sched_evt.ref_outside);

  // Mode changes between jobs
  c_dual_after_single :
  cover property (@(posedge clk) disable iff (!rst_n)
      marker_in && seen_job_q && in_dual && !prev_dual_q && ingest_drift_smp.err == ST_OK);

  c_single_after_dual :
  cover property (@(posedge clk) disable iff (!rst_n)
      marker_in && seen_job_q && !in_dual && prev_dual_q && ingest_drift_smp.err == ST_OK);

endmodule

bind sdw_drift sdw_drift_chk u_sdw_drift_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .sched_all_abort      (sched_all_abort),
    .ingest_drift_valid   (ingest_drift_valid),
    .drift_ingest_ready   (drift_ingest_ready),
    .ingest_drift_smp     (ingest_drift_smp),
    .drift_cfg_cal_valid  (drift_cfg_cal_valid),
    .drift_cfg_cal_req    (drift_cfg_cal_req),
    .drift_sched_evt_valid(drift_sched_evt_valid),
    .drift_sched_evt      (drift_sched_evt),
    .drift_cov_valid      (drift_cov_valid),
    .cov_drift_ready      (cov_drift_ready),
    .drift_cov_smp        (drift_cov_smp),
    .cal_valid            (cal_valid),
    .fifo_in_ready        (fifo_in_ready),
    .fifo_in              (fifo_in),
    .cal_in_valid         (cal_in_valid),
    .cal_eop              (cal_in_side.eop),
    .cal_in_port          (cal_in_side.port),
    .cal_out_eop          (cal_side.eop),
    .rx_take              (rx_take),
    .in_dual              (in_dual),
    .job_dual             (job_dual),
    .estimate_start       (state_q == D_GATE && gate_status == ST_OK),
    .whole_sweeps         (whole_sweeps),
    .pairs_found          (pair_count != '0),
    .est_flight_q         (est_flight_q),
    .emit_flight_q        (emit_flight_q)
);
