// Ingest checker

module sdw_ingest_chk
  import sdw_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         sched_all_abort,
    input logic                         s_axis_tvalid,
    input logic                         s_axis_tready,
    input logic           [       31:0] s_axis_tdata,
    input logic           [        7:0] s_axis_tuser,
    input logic                         s_axis_tlast,
    input logic                         ingest_sched_alloc_req,
    input logic                         sched_ingest_alloc_gnt,
    input logic                         ingest_sched_hdr_valid,
    input logic                         ingest_sched_close_valid,
    input logic                         ingest_drift_valid,
    input logic                         drift_ingest_ready,
    input sdw_ing_smp_t                 ingest_drift_smp,
    input sdw_bank_tab_t  [N_BANKS-1:0] cfg_all_tab,
    input sdw_bank_dual_t [N_BANKS-1:0] cfg_all_dual,
    input logic                         first_beat,
    input logic                         accept,
    input logic                         discard_q,
    input logic                         skid_ready,
    input logic                         forward_sample,
    input logic                         forward_marker,
    input logic                         marker_hold,
    input logic                         marker_pending_q,
    input logic                         skid_push,
    input sdw_ing_smp_t                 skid_in,
    input logic                         bank_sel,
    input logic                         beat_valid,
    input logic           [       31:0] beat_data,
    input logic           [        7:0] beat_user,
    input logic                         beat_last,
    input logic                         port_spare_valid
);

  localparam int unsigned BEAT_POS_W = 8;
  localparam int unsigned SW_FIRST = 3 + N_REF;
  localparam int unsigned FORWARD_W = 8;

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
  assert property (@(posedge clk) disable iff (!rst_n)
      !(forward_sample && forward_marker) && !(marker_pending_q && (forward_sample || forward_marker)))
  else $error("two pushes in one cycle");

  // Send a held marker before anything else
  a_pending_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      marker_pending_q && skid_ready && !sched_all_abort |-> skid_push && skid_in.eop)
  else $error("held marker not sent");

  a_pending_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
      marker_pending_q && skid_ready |=> !marker_pending_q)
  else $error("held marker stayed after it was sent");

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
      if (forward_marker || marker_hold) begin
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
      accept && beat_last && !discard_q && !sched_all_abort |-> forward_marker || marker_hold)
  else $error("TLAST of a live packet gave no marker");

  a_marker_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      forward_marker || marker_hold |-> accept && beat_last && (first_beat || !marked_q))
  else $error("second marker for one job");

  a_hold_is_sample :
  assert property (@(posedge clk) disable iff (!rst_n) marker_hold |-> forward_sample && !first_beat)
  else $error("marker held without a forwarded TLAST sample");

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

  // Follow the packet with the map and mode of its bank
  logic                            pkt_dual_q;
  logic                            pkt_bank_q;
  logic           [BEAT_POS_W-1:0] pkt_pos_q;
  logic           [BEAT_POS_W-1:0] beat_pos;
  logic           [  SW_IDX_W-1:0] n_sw_q;
  logic           [  SW_IDX_W-1:0] whole_q;
  logic           [  SW_IDX_W-1:0] sweep_q;
  logic           [  SW_IDX_W-1:0] beat_n;
  logic           [  SW_IDX_W-1:0] beat_in_sweep;
  logic           [    N_PORT-1:0] sweep_seen_q;
  logic                            port_bad_q;
  logic                            port_bad_trailing_q;
  logic                            beat_sw;
  sdw_map_entry_t                  beat_entry;
  logic                            beat_pol;
  logic           [    PORT_W-1:0] beat_port;
  logic                            beat_repeat;
  logic                            beat_bad;
  logic           [ FORWARD_W-1:0] forwarded_q;
  logic           [ FORWARD_W-1:0] forwarded_due;
  logic                            marker_push;
  logic                            sample_push;
  logic           [ CTE_LEN_W-1:0] len_field;
  logic           [  SW_IDX_W-1:0] n_sw_field;
  logic                            sweep_alternate_q;
  logic                            sweep_blocks_q;
  logic                            sweep_first_pol_q;
  logic                            sweep_prev_pol_q;

  assign beat_pos = first_beat ? '0 : pkt_pos_q;
  assign beat_sw = !first_beat && (pkt_pos_q >= BEAT_POS_W'(SW_FIRST));
  assign beat_n = SW_IDX_W'(beat_pos - BEAT_POS_W'(SW_FIRST));
  assign beat_in_sweep = beat_n & (sweep_q - 1'b1);
  assign beat_entry = cfg_all_tab[pkt_bank_q].map[beat_user[TUSER_ANT_LSB+:ANT_W]];
  assign beat_pol = pkt_dual_q && cfg_all_dual[pkt_bank_q].pol[beat_user[TUSER_ANT_LSB+:ANT_W]];
  assign beat_port = {beat_pol, beat_entry.elem};
  assign beat_repeat = (beat_in_sweep != '0) && sweep_seen_q[beat_port];
  assign beat_bad = !beat_entry.valid || beat_repeat;
  assign len_field = beat_data[HDR1_LEN_LSB+:CTE_LEN_W];
  assign n_sw_field    = beat_data[HDR1_SLOT_BIT] ? SW_IDX_W'(2 * len_field - 3) :
      SW_IDX_W'(4 * len_field - 6);
  assign marker_push = skid_push && skid_ready && skid_in.eop && !sched_all_abort;
  assign sample_push = skid_push && skid_ready && !skid_in.eop && !sched_all_abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pkt_pos_q <= '0;
    end else if (accept) begin
      pkt_pos_q <= (beat_pos == '1) ? beat_pos : beat_pos + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (accept && first_beat) begin
      pkt_dual_q          <= cfg_all_dual[bank_sel].dual;
      pkt_bank_q          <= bank_sel;
      port_bad_q          <= 1'b0;
      port_bad_trailing_q <= 1'b0;
      n_sw_q              <= '0;
      whole_q             <= '0;
      sweep_q             <= SW_IDX_W'(SWEEP_SINGLE);
    end
    if (accept && (beat_pos == BEAT_POS_W'(1))) begin
      n_sw_q <= n_sw_field;
      sweep_q <= pkt_dual_q ? SW_IDX_W'(SWEEP_DUAL) : SW_IDX_W'(SWEEP_SINGLE);
      whole_q <= pkt_dual_q ? (n_sw_field >> $clog2(
          SWEEP_DUAL
      )) : (n_sw_field >> $clog2(
          SWEEP_SINGLE
      ));
    end
    if (accept && beat_sw) begin
      sweep_seen_q <= ((beat_in_sweep == '0) ? '0 : sweep_seen_q) | (N_PORT'(1) << beat_port);
      if (beat_bad) begin
        port_bad_q <= 1'b1;
      end
      if (beat_repeat && (beat_n >= SW_IDX_W'(whole_q * sweep_q))) begin
        port_bad_trailing_q <= 1'b1;
      end
    end
  end

  // Count the samples of a packet up to its marker
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forwarded_q <= '0;
    end else if (sched_all_abort || marker_push) begin
      forwarded_q <= '0;
    end else if (sample_push) begin
      forwarded_q <= forwarded_q + 1'b1;
    end
  end

  // Whole sweeps, and the trailing beats of a packet of one sweep
  assign forwarded_due = FORWARD_W'(N_REF) + FORWARD_W'(N_ELEM) * FORWARD_W'(skid_in.n_snap) +
      ((whole_q == SW_IDX_W'(1)) ? FORWARD_W'(n_sw_q - sweep_q) : '0);

  a_forward_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      marker_push && (skid_in.err == ST_OK) |-> forwarded_q == forwarded_due)
  else $error("good marker after %0d samples, %0d due", forwarded_q, forwarded_due);

  a_snap_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      marker_push && (skid_in.err == ST_OK) |->
      32'(skid_in.n_snap) == (pkt_dual_q ? 32'(2 * whole_q) : 32'(whole_q)))
  else $error("n_snap disagrees with the sweeps of the packet's mode");

  a_good_ports :
  assert property (@(posedge clk) disable iff (!rst_n)
      marker_push && (skid_in.err == ST_OK) |-> !port_bad_q)
  else $error("good marker after a repeated port or an unmapped index");

  a_dual_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      marker_push && (skid_in.err == ST_OK) && pkt_dual_q |-> n_sw_q >= SW_IDX_W'(SWEEP_DUAL))
  else $error("good dual packet shorter than one sweep");

  a_single_pol :
  assert property (@(posedge clk) disable iff (!rst_n) sample_push && !pkt_dual_q |-> !skid_in.pol)
  else $error("polarization 1 forwarded from a single bank");

  a_sweep_unique :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && beat_sw && beat_repeat && !discard_q |-> !forward_sample)
  else $error("repeated port forwarded");

  // Classify the polarization order of every whole dual sweep
  always_ff @(posedge clk) begin
    if (accept && beat_sw) begin
      sweep_prev_pol_q <= beat_pol;
      if (beat_in_sweep == '0) begin
        sweep_first_pol_q <= beat_pol;
        sweep_alternate_q <= 1'b1;
        sweep_blocks_q    <= 1'b1;
      end else begin
        if (beat_pol == sweep_prev_pol_q) begin
          sweep_alternate_q <= 1'b0;
        end
        if (beat_pol != (sweep_first_pol_q ^ (beat_in_sweep >= SW_IDX_W'(N_ELEM)))) begin
          sweep_blocks_q <= 1'b0;
        end
      end
    end
  end

  logic sweep_end;
  logic sweep_alternate;
  logic sweep_blocks;

  assign sweep_end = accept && beat_sw && pkt_dual_q && !port_bad_q && !beat_bad &&
      (beat_in_sweep == SW_IDX_W'(SWEEP_DUAL - 1)) && (beat_n < SW_IDX_W'(whole_q * sweep_q));
  assign sweep_alternate = sweep_alternate_q && (beat_pol != sweep_prev_pol_q);
  assign sweep_blocks = sweep_blocks_q && (beat_pol == !sweep_first_pol_q);

  // Dual orders and packet shapes
  c_dual_sweep_blocks :
  cover property (@(posedge clk) disable iff (!rst_n) sweep_end && sweep_blocks);

  c_dual_sweep_alternate :
  cover property (@(posedge clk) disable iff (!rst_n) sweep_end && sweep_alternate);

  c_dual_sweep_mixed :
  cover property (@(posedge clk) disable iff (!rst_n) sweep_end && !sweep_blocks && !sweep_alternate);

  c_dual_one_sweep :
  cover property (@(posedge clk) disable iff (!rst_n)
      marker_push && (skid_in.err == ST_OK) && pkt_dual_q && (whole_q == SW_IDX_W'(1)));

  c_dual_two_sweeps :
  cover property (@(posedge clk) disable iff (!rst_n)
      marker_push && (skid_in.err == ST_OK) && pkt_dual_q && (whole_q == SW_IDX_W'(2)));

  c_single_one_snapshot :
  cover property (@(posedge clk) disable iff (!rst_n)
      marker_push && (skid_in.err == ST_OK) && !pkt_dual_q && (whole_q == SW_IDX_W'(1)));

  c_dual_too_short :
  cover property (@(posedge clk) disable iff (!rst_n)
      marker_push && (skid_in.err == ST_ERR_LENGTH) && pkt_dual_q &&
      (n_sw_q >= SW_IDX_W'(SWEEP_SINGLE)) && (n_sw_q < SW_IDX_W'(SWEEP_DUAL)));

  c_repeat_trailing :
  cover property (@(posedge clk) disable iff (!rst_n)
      marker_push && (skid_in.err == ST_ERR_ANTENNA) && port_bad_trailing_q);

  c_dual_repeat_trailing :
  cover property (@(posedge clk) disable iff (!rst_n)
      marker_push && (skid_in.err == ST_ERR_ANTENNA) && port_bad_trailing_q && pkt_dual_q);

  c_marker_held :
  cover property (@(posedge clk) disable iff (!rst_n) marker_hold);

  c_marker_held_one_beat_next :
  cover property (@(posedge clk) disable iff (!rst_n)
      marker_pending_q && first_beat && beat_valid && beat_last);

  // Report the dual cover points of the run
  int hits_blocks = 0;
  int hits_alternate = 0;
  int hits_mixed = 0;
  int hits_one_sweep = 0;
  int hits_two_sweeps = 0;
  int hits_too_short = 0;
  int hits_repeat_trailing = 0;
  int hits_held = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      hits_blocks <= hits_blocks + int'(sweep_end && sweep_blocks);
      hits_alternate <= hits_alternate + int'(sweep_end && sweep_alternate);
      hits_mixed <= hits_mixed + int'(sweep_end && !sweep_blocks && !sweep_alternate);
      hits_one_sweep <= hits_one_sweep +
          int'(marker_push && (skid_in.err == ST_OK) && pkt_dual_q && (whole_q == SW_IDX_W'(1)));
      hits_two_sweeps <= hits_two_sweeps +
          int'(marker_push && (skid_in.err == ST_OK) && pkt_dual_q && (whole_q == SW_IDX_W'(2)));
      hits_too_short <= hits_too_short +
          int'(marker_push && (skid_in.err == ST_ERR_LENGTH) && pkt_dual_q &&
          (n_sw_q >= SW_IDX_W'(SWEEP_SINGLE)) && (n_sw_q < SW_IDX_W'(SWEEP_DUAL)));
      hits_repeat_trailing <= hits_repeat_trailing +
          int'(marker_push && (skid_in.err == ST_ERR_ANTENNA) && port_bad_trailing_q);
      hits_held <= hits_held + int'(marker_hold);
    end
  end

  final begin
    $display("ingest checker: dual sweeps blocks %0d, alternate %0d, mixed %0d", hits_blocks,
             hits_alternate, hits_mixed);
    $display(
        "ingest checker: dual one sweep %0d, two sweeps %0d, too short %0d, trailing repeat %0d, held markers %0d",
        hits_one_sweep, hits_two_sweeps, hits_too_short, hits_repeat_trailing, hits_held);
  end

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
    .cfg_all_tab             (cfg_all_tab),
    .cfg_all_dual            (cfg_all_dual),
    .first_beat              (first_beat),
    .accept                  (accept),
    .discard_q               (discard_q),
    .skid_ready              (skid_ready),
    .forward_sample          (forward_sample),
    .forward_marker          (forward_marker),
    .marker_hold             (marker_hold),
    .marker_pending_q        (marker_pending_q),
    .skid_push               (skid_push),
    .skid_in                 (skid_in),
    .bank_sel                (bank_sel),
    .beat_valid              (beat_valid),
    .beat_data               (beat_data),
    .beat_user               (beat_user),
    .beat_last               (beat_last),
    .port_spare_valid        (port_spare_valid_q)
);
