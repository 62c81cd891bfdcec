// Ingest checker

module sdw_ingest_chk
  import sdw_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                sched_all_abort,
    input logic                s_axis_tvalid,
    input logic                s_axis_tready,
    input logic         [31:0] s_axis_tdata,
    input logic         [ 7:0] s_axis_tuser,
    input logic                s_axis_tlast,
    input logic                ingest_sched_alloc_req,
    input logic                sched_ingest_alloc_gnt,
    input logic                ingest_sched_hdr_valid,
    input logic                ingest_sched_close_valid,
    input logic                ingest_drift_valid,
    input logic                drift_ingest_ready,
    input sdw_ing_smp_t        ingest_drift_smp,
    input logic                first_beat,
    input logic                accept,
    input logic                discard_q,
    input logic                skid_ready,
    input logic                forward_sample,
    input logic                forward_marker,
    input logic                beat_valid,
    input logic                beat_last,
    input logic                port_spare_valid
);

  logic marked_q;
  logic hdr_seen_q;
  logic open_q;

  // Check the output stream
  sdw_stream_chk #(
      .W($bits(sdw_ing_smp_t))
  ) u_out_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .abort  (sched_all_abort),
      .valid  (ingest_drift_valid),
      .ready  (drift_ingest_ready),
      .payload(ingest_drift_smp)
  );

  // Expect the IQ port to hold its beat
  a_port_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid &&
      $stable(
      {s_axis_tdata, s_axis_tuser, s_axis_tlast}
  ))
  else $error("IQ port beat changed before TREADY");

  // Take a port beat only with room in the stage
  a_port_room :
  assert property (@(posedge clk) disable iff (!rst_n) s_axis_tready |-> !port_spare_valid)
  else $error("IQ port stage overrun");

  logic running_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  a_port_ready_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      running_q |-> s_axis_tready == !port_spare_valid)
  else $error("TREADY disagrees with the room in the IQ port stage");

  a_port_ready_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !running_q |-> !s_axis_tready)
  else $error("TREADY high in the first cycle after reset");

  a_accept_needs_beat :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> beat_valid)
  else $error("ingest accepted an empty port stage");

  // Accept a first beat only with a grant
  a_first_needs_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && first_beat |-> sched_ingest_alloc_gnt && ingest_sched_alloc_req)
  else $error("first beat accepted without a grant");

  a_grant_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_ingest_alloc_gnt |-> ingest_sched_alloc_req)
  else $error("grant without a request");

  // Never push into a full skid buffer
  a_skid_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      forward_sample || forward_marker |-> skid_ready)
  else $error("ingest output overflow");

  a_one_push :
  assert property (@(posedge clk) disable iff (!rst_n) !(forward_sample && forward_marker))
  else $error("sample and marker in one cycle");

  // Give every packet that is not aborted exactly one marker
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marked_q   <= 1'b0;
      hdr_seen_q <= 1'b0;
      open_q     <= 1'b0;
    end else begin
      if (accept && first_beat) begin
        marked_q <= 1'b0;
        open_q   <= 1'b1;
      end
      if (forward_marker) begin
        marked_q <= 1'b1;
      end
      if (accept && beat_last) begin
        open_q <= 1'b0;
      end
      if (accept && first_beat) begin
        hdr_seen_q <= 1'b0;
      end else if (ingest_sched_hdr_valid) begin
        hdr_seen_q <= 1'b1;
      end
    end
  end

  a_marker_at_tlast :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && beat_last && !discard_q |-> forward_marker)
  else $error("TLAST of a live packet gave no marker");

  a_marker_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      forward_marker |-> accept && beat_last && (first_beat || !marked_q))
  else $error("second marker for one job");

  a_close_once :
  assert property (@(posedge clk) disable iff (!rst_n) ingest_sched_close_valid |-> $past(
      accept && beat_last
  ))
  else $error("close event without TLAST");

  a_hdr_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingest_sched_hdr_valid |-> !hdr_seen_q || $past(
      accept && first_beat
  ))
  else $error("second header event for one packet");

  a_hdr_before_close :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingest_sched_close_valid |-> hdr_seen_q || ingest_sched_hdr_valid)
  else $error("packet closed without a header event");

  a_open_tracks :
  assert property (@(posedge clk) disable iff (!rst_n) open_q == !first_beat)
  else $error("packet open flag disagrees with the checker");

endmodule

bind sdw_ingest sdw_ingest_chk u_sdw_ingest_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .sched_all_abort         (sched_all_abort),
    .s_axis_tvalid           (s_axis_tvalid),
    .s_axis_tready           (s_axis_tready),
    .s_axis_tdata            (s_axis_tdata),
    .s_axis_tuser            (s_axis_tuser),
    .s_axis_tlast            (s_axis_tlast),
    .ingest_sched_alloc_req  (ingest_sched_alloc_req),
    .sched_ingest_alloc_gnt  (sched_ingest_alloc_gnt),
    .ingest_sched_hdr_valid  (ingest_sched_hdr_valid),
    .ingest_sched_close_valid(ingest_sched_close_valid),
    .ingest_drift_valid      (ingest_drift_valid),
    .drift_ingest_ready      (drift_ingest_ready),
    .ingest_drift_smp        (ingest_drift_smp),
    .first_beat              (first_beat),
    .accept                  (accept),
    .discard_q               (discard_q),
    .skid_ready              (skid_ready),
    .forward_sample          (forward_sample),
    .forward_marker          (forward_marker),
    .beat_valid              (beat_valid),
    .beat_last               (beat_last),
    .port_spare_valid        (port_spare_valid_q)
);
