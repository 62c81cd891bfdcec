// IQ packet ingest

module sdw_ingest
  import sdw_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         sched_all_abort,
    input  logic                         s_axis_tvalid,
    output logic                         s_axis_tready,
    input  logic           [TDATA_W-1:0] s_axis_tdata,
    input  logic           [TUSER_W-1:0] s_axis_tuser,
    input  logic                         s_axis_tlast,
    output logic                         ingest_sched_alloc_req,
    input  logic                         sched_ingest_alloc_gnt,
    input  logic           [  JOB_W-1:0] sched_ingest_alloc_slot,
    input  logic           [  SEQ_W-1:0] sched_ingest_alloc_seq,
    input  logic                         sched_ingest_alloc_bank,
    output logic                         ingest_sched_hdr_valid,
    output sdw_hdr_evt_t                 ingest_sched_hdr,
    output logic                         ingest_sched_close_valid,
    output logic           [  JOB_W-1:0] ingest_sched_close_slot,
    input  sdw_bank_tab_t  [N_BANKS-1:0] cfg_all_tab,
    input  sdw_bank_dual_t [N_BANKS-1:0] cfg_all_dual,
    output logic                         ingest_drift_valid,
    input  logic                         drift_ingest_ready,
    output sdw_ing_smp_t                 ingest_drift_smp
);

  localparam int unsigned BEAT_POS_W = 8;
  localparam int unsigned HDR_BEATS = 3;
  localparam int unsigned REF_FIRST = HDR_BEATS;
  localparam int unsigned SW_FIRST = REF_FIRST + N_REF;
  localparam int unsigned SNAP_LEN = N_ELEM;
  localparam int unsigned SNAP_LOG2 = $clog2(SNAP_LEN);
  localparam int unsigned SWEEP_DUAL_LOG2 = $clog2(SWEEP_DUAL);
  localparam logic [BEAT_POS_W-1:0] POS_MAX = '1;
  localparam logic [BEAT_POS_W-1:0] LEN_POS = 1;
  localparam logic [BEAT_POS_W-1:0] STAMP_POS = 2;
  localparam logic [2:0] FLAGS_HDR = 3'b100;
  localparam logic [2:0] FLAGS_SW = 3'b010;
  localparam logic [2:0] FLAGS_REF = 3'b001;

  typedef struct packed {
    logic               last;
    logic [TUSER_W-1:0] user;
    logic [TDATA_W-1:0] data;
  } sdw_port_beat_t;

  // Port stage
  logic                            port_ready_q;
  logic                            port_main_valid_q;
  logic                            port_spare_valid_q;
  sdw_port_beat_t                  port_main_q;
  sdw_port_beat_t                  port_spare_q;
  logic                            port_take;
  logic                            port_give;
  logic                            port_main_valid_next;
  logic                            port_spare_valid_next;
  logic                            beat_valid;
  logic           [   TDATA_W-1:0] beat_data;
  logic           [   TUSER_W-1:0] beat_user;
  logic                            beat_last;

  // Packet state
  logic                            open_q;
  logic                            discard_q;
  logic           [BEAT_POS_W-1:0] pos_q;
  sdw_status_e                     status_q;
  sdw_job_tag_t                    tag_q;
  logic                            bank_q;
  logic                            dual_q;
  logic                            hdr_sent_q;

  // Header fields and derived counts
  logic           [          31:0] addr_low_q;
  logic           [          31:0] beat1_q;
  logic           [          31:0] stamp_q;
  logic           [    SNAP_W-1:0] n_snap_q;
  logic           [BEAT_POS_W-1:0] last_pos_q;
  logic                            trail_forward_q;
  logic           [    N_PORT-1:0] seen_q;

  // Beat decode
  logic                            first_beat;
  logic                            skid_ready;
  logic                            accept;
  logic           [BEAT_POS_W-1:0] pos;
  logic           [           2:0] flags;
  logic           [           2:0] flags_expected;
  logic           [     ANT_W-1:0] antenna;
  sdw_map_entry_t [     N_ANT-1:0] map_cur;
  logic           [     ANT_W-1:0] ref_ant_cur;
  sdw_map_entry_t                  map_entry;
  sdw_map_entry_t                  ref_entry;
  logic           [     N_ANT-1:0] pol_cur;
  logic                            map_pol;
  logic                            ref_pol;
  logic           [    PORT_W-1:0] port;
  logic                            is_hdr;
  logic                            is_ref;
  logic                            is_sw;
  logic           [  SW_IDX_W-1:0] sw_index;
  logic                            sweep_start;
  logic           [ CTE_LEN_W-1:0] len_field;
  logic                            slot_field;
  logic           [  SW_IDX_W-1:0] n_sw_field;
  logic           [  SW_IDX_W-1:0] sweep_len;
  logic           [  SW_IDX_W-1:0] whole_sweeps;
  logic           [    SNAP_W-1:0] n_snap_field;
  logic                            err_header;
  logic                            err_len_field;
  logic                            err_extra;
  logic                            err_ref_ant;
  logic                            err_sw_ant;
  logic                            err_trunc;
  sdw_status_e                     beat_status;
  logic                            clean;
  logic                            forward_sample;
  logic                            forward_marker;
  logic                            marker_hold;
  logic                            marker_pending_q;
  sdw_ing_smp_t                    marker_pending_smp_q;
  sdw_ing_smp_t                    out_smp;
  sdw_ing_smp_t                    skid_in;
  logic                            skid_push;
  logic                            bank_sel;

  // Register the port
  // TREADY is a flop that looks one edge ahead at the spare register, so no input reaches it
  // through logic and the stage still takes one beat a cycle.
  assign port_take = s_axis_tvalid && port_ready_q;
  assign port_give = port_main_valid_q && accept;
  assign port_main_valid_next = (port_give || !port_main_valid_q) ?
      (port_take || port_spare_valid_q) : 1'b1;
  assign port_spare_valid_next = (port_take && port_main_valid_q && !port_give) ? 1'b1 :
      (port_give ? 1'b0 : port_spare_valid_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_ready_q       <= 1'b0;
      port_main_valid_q  <= 1'b0;
      port_spare_valid_q <= 1'b0;
    end else begin
      port_ready_q       <= !port_spare_valid_next;
      port_main_valid_q  <= port_main_valid_next;
      port_spare_valid_q <= port_spare_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    if (port_give || !port_main_valid_q) begin
      port_main_q <= port_spare_valid_q ? port_spare_q : '{
          last: s_axis_tlast,
          user: s_axis_tuser,
          data: s_axis_tdata
      };
    end
    if (port_take && port_main_valid_q && !port_give) begin
      port_spare_q <= '{last: s_axis_tlast, user: s_axis_tuser, data: s_axis_tdata};
    end
  end

  assign s_axis_tready = port_ready_q;
  assign beat_valid = port_main_valid_q;
  assign beat_data = port_main_q.data;
  assign beat_user = port_main_q.user;
  assign beat_last = port_main_q.last;

  // Handshake with the job table
  assign first_beat = !open_q;
  // A one-beat packet waits while the marker of the packet before is still pending, because
  // it would push its own marker in the same cycle.
  assign ingest_sched_alloc_req = first_beat && beat_valid && skid_ready &&
      !(marker_pending_q && beat_last);
  assign accept = beat_valid && skid_ready &&
      (first_beat ? (ingest_sched_alloc_req && sched_ingest_alloc_gnt) : 1'b1);

  // Decode the beat against its position
  assign pos = first_beat ? '0 : pos_q;
  assign flags = beat_user[TUSER_HDR_BIT:TUSER_REF_BIT];
  assign antenna = beat_user[TUSER_ANT_LSB+:ANT_W];
  assign bank_sel = first_beat ? sched_ingest_alloc_bank : bank_q;
  assign map_cur = cfg_all_tab[bank_sel].map;
  assign ref_ant_cur = cfg_all_tab[bank_sel].ref_ant;
  assign map_entry = map_cur[antenna];
  assign ref_entry = map_cur[ref_ant_cur];

  // Ports of a dual bank, polarization 0 in a single one
  assign pol_cur = cfg_all_dual[bank_sel].pol;
  assign map_pol = dual_q && pol_cur[antenna];
  assign ref_pol = dual_q && pol_cur[ref_ant_cur];
  assign port = {map_pol, map_entry.elem};
  assign is_hdr = (pos < BEAT_POS_W'(HDR_BEATS));
  assign is_ref = !is_hdr && (pos < BEAT_POS_W'(SW_FIRST));
  assign is_sw = !is_hdr && !is_ref;
  assign sw_index = SW_IDX_W'(pos - BEAT_POS_W'(SW_FIRST));
  assign sweep_start = dual_q ? (sw_index[SWEEP_DUAL_LOG2-1:0] == '0) :
      (sw_index[SNAP_LOG2-1:0] == '0);
  assign flags_expected = is_hdr ? FLAGS_HDR : (is_ref ? FLAGS_REF : FLAGS_SW);

  // Length fields of header beat 1
  assign len_field = beat_data[HDR1_LEN_LSB+:CTE_LEN_W];
  assign slot_field = beat_data[HDR1_SLOT_BIT];
  assign n_sw_field = slot_field ? SW_IDX_W'(2 * len_field - 3) : SW_IDX_W'(4 * len_field - 6);
  assign sweep_len = dual_q ? SW_IDX_W'(SWEEP_DUAL) : SW_IDX_W'(SWEEP_SINGLE);
  assign whole_sweeps = dual_q ? (n_sw_field >> SWEEP_DUAL_LOG2) : (n_sw_field >> SNAP_LOG2);
  assign n_snap_field = dual_q ? SNAP_W'({whole_sweeps, 1'b0}) : SNAP_W'(whole_sweeps);

  // Checks in priority order
  assign err_header = (flags != flags_expected) || (beat_last && pos < STAMP_POS);
  assign err_len_field = (pos == LEN_POS) &&
                         ((len_field < CTE_LEN_W'(CTE_LEN_MIN)) ||
                          (len_field > CTE_LEN_W'(CTE_LEN_MAX)) ||
                          (n_sw_field < sweep_len));
  assign err_extra = (pos == last_pos_q) && is_sw && !beat_last;
  assign err_ref_ant = is_ref && ((antenna != ref_ant_cur) || !ref_entry.valid);
  assign err_sw_ant = is_sw && (!map_entry.valid || (!sweep_start && seen_q[port]));
  assign err_trunc = beat_last && (pos >= STAMP_POS) && (pos < last_pos_q);

  always_comb begin
    if (err_header) begin
      beat_status = ST_ERR_HEADER;
    end else if (err_len_field || err_extra) begin
      beat_status = ST_ERR_LENGTH;
    end else if (err_ref_ant || err_sw_ant) begin
      beat_status = ST_ERR_ANTENNA;
    end else if (err_trunc) begin
      beat_status = ST_ERR_TRUNC;
    end else begin
      beat_status = ST_OK;
    end
  end

  // Decide what the beat forwards
  assign clean = (status_q == ST_OK || first_beat) && (beat_status == ST_OK);
  assign forward_sample = accept && !discard_q && clean &&
      (is_ref || (is_sw && (trail_forward_q || (sw_index < {n_snap_q, SNAP_LOG2'(0)}))));
  assign forward_marker = accept && !discard_q && beat_last && !forward_sample;

  // Hold the marker one cycle when the TLAST beat forwards its own sample. The next beat is a
  // first beat, which forwards nothing unless it also ends its packet.
  assign marker_hold = forward_sample && beat_last && !sched_all_abort;

  always_comb begin
    out_smp = '0;
    out_smp.tag      = first_beat ? sdw_job_tag_t'({sched_ingest_alloc_slot,
                                                    sched_ingest_alloc_seq[SEQ_TAG_W-1:0]})
                                  : tag_q;
    if (forward_marker) begin
      out_smp.eop    = 1'b1;
      out_smp.err    = (status_q != ST_OK && !first_beat) ? status_q : beat_status;
      out_smp.n_snap = (out_smp.err == ST_OK) ? n_snap_q : '0;
    end else begin
      out_smp.err     = ST_OK;
      out_smp.n_snap  = n_snap_q;
      out_smp.ref_smp = is_ref;
      out_smp.index   = is_ref ? SW_IDX_W'(pos - BEAT_POS_W'(REF_FIRST)) : sw_index;
      out_smp.pol     = is_ref ? ref_pol : map_pol;
      out_smp.elem    = is_ref ? ref_entry.elem : map_entry.elem;
      out_smp.i       = beat_data[IQ_W-1:0];
      out_smp.q       = beat_data[TDATA_W-1:IQ_W];
    end
  end

  // Keep the marker of a packet whose TLAST beat was a sample
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marker_pending_q <= 1'b0;
    end else if (sched_all_abort) begin
      marker_pending_q <= 1'b0;
    end else if (marker_hold) begin
      marker_pending_q <= 1'b1;
    end else if (skid_ready) begin
      marker_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (marker_hold) begin
      marker_pending_smp_q <= '{
          tag: tag_q,
          eop: 1'b1,
          err: ST_OK,
          n_snap: n_snap_q,
          default: '0
      };
    end
  end

  assign skid_push = forward_sample || forward_marker || marker_pending_q;
  assign skid_in   = marker_pending_q ? marker_pending_smp_q : out_smp;

  // Output skid buffer
  sdw_skid #(
      .T(sdw_ing_smp_t)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (sched_all_abort),
      .in_valid (skid_push),
      .in_ready (skid_ready),
      .in_data  (skid_in),
      .out_valid(ingest_drift_valid),
      .out_ready(drift_ingest_ready),
      .out_data (ingest_drift_smp)
  );

  // Track the open packet, its position and its status
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q     <= 1'b0;
      discard_q  <= 1'b0;
      pos_q      <= '0;
      status_q   <= ST_OK;
      hdr_sent_q <= 1'b0;
    end else begin
      if (accept) begin
        open_q <= !beat_last;
        pos_q  <= (pos == POS_MAX) ? pos : pos + 1'b1;
        if (first_beat || status_q == ST_OK) begin
          status_q <= beat_status;
        end
        if (pos == STAMP_POS || beat_last) begin
          hdr_sent_q <= 1'b1;
        end
        if (first_beat) begin
          hdr_sent_q <= beat_last;
        end
      end
      if (accept && beat_last) begin
        discard_q <= 1'b0;
      end else if (sched_all_abort && (open_q || accept)) begin
        discard_q <= 1'b1;
      end
    end
  end

  // Latch the job at the grant
  always_ff @(posedge clk) begin
    if (accept && first_beat) begin
      tag_q  <= sdw_job_tag_t'({sched_ingest_alloc_slot, sched_ingest_alloc_seq[SEQ_TAG_W-1:0]});
      bank_q <= sched_ingest_alloc_bank;
      dual_q <= cfg_all_dual[sched_ingest_alloc_bank].dual;
    end
  end

  // Capture header fields by position
  always_ff @(posedge clk) begin
    if (accept) begin
      if (first_beat) begin
        addr_low_q <= beat_data;
        beat1_q    <= '0;
        stamp_q    <= '0;
      end
      if (pos == LEN_POS) begin
        beat1_q         <= beat_data;
        n_snap_q        <= n_snap_field;
        trail_forward_q <= (whole_sweeps == SW_IDX_W'(1));
        last_pos_q      <= BEAT_POS_W'(SW_FIRST - 1) + BEAT_POS_W'(n_sw_field);
      end
      if (pos == STAMP_POS) begin
        stamp_q <= beat_data;
      end
    end
  end

  // Mark the ports seen in the current sweep
  always_ff @(posedge clk) begin
    if (accept && is_sw) begin
      seen_q <= (sweep_start ? '0 : seen_q) | (N_PORT'(1) << port);
    end
  end

  // Post the header and close events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingest_sched_hdr_valid   <= 1'b0;
      ingest_sched_close_valid <= 1'b0;
    end else begin
      ingest_sched_hdr_valid   <= accept && (first_beat ? 1'b1 : !hdr_sent_q) &&
                                  (pos == STAMP_POS || beat_last);
      ingest_sched_close_valid <= accept && beat_last;
    end
  end

  always_ff @(posedge clk) begin
    if (accept && beat_last) begin
      ingest_sched_close_slot <= first_beat ? sched_ingest_alloc_slot : tag_q.slot;
    end
  end

  assign ingest_sched_hdr.slot          = tag_q.slot;
  assign ingest_sched_hdr.hdr.dev_addr  = {beat1_q[HDR1_ADDR_HI_LSB+:DEV_ADDR_W-32], addr_low_q};
  assign ingest_sched_hdr.hdr.channel   = beat1_q[HDR1_CHAN_LSB+:CHAN_W];
  assign ingest_sched_hdr.hdr.cte_len   = beat1_q[HDR1_LEN_LSB+:CTE_LEN_W];
  assign ingest_sched_hdr.hdr.slot_2us  = beat1_q[HDR1_SLOT_BIT];
  assign ingest_sched_hdr.hdr.timestamp = stamp_q;

endmodule
