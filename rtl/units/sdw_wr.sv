// Result ring writer

module sdw_wr
  import sdw_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic sched_all_abort,

    input  logic              track_wr_valid,
    output logic              wr_track_ready,
    input  sdw_track_result_t track_wr_result,

    input  logic                      sched_wr_head_valid,
    input  logic          [JOB_W-1:0] sched_wr_head_slot,
    input  sdw_job_desc_t             sched_wr_head_desc,
    input  sdw_job_stat_t             sched_wr_head_stat,
    output logic                      wr_sched_issue,
    output logic                      wr_sched_retire,

    input  sdw_ring_cfg_t  cfg_wr_ring,
    output sdw_ring_stat_t wr_cfg_stat,
    input  logic           cfg_wr_clear_err,
    output logic           wr_cfg_drop,

    output logic                    m_axi_awvalid,
    input  logic                    m_axi_awready,
    output logic [    AXI_ID_W-1:0] m_axi_awid,
    output logic [  AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [   AXI_LEN_W-1:0] m_axi_awlen,
    output logic [             2:0] m_axi_awsize,
    output logic [             1:0] m_axi_awburst,
    output logic [             3:0] m_axi_awcache,
    output logic [             2:0] m_axi_awprot,
    output logic                    m_axi_wvalid,
    input  logic                    m_axi_wready,
    output logic [  AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_DATA_W/8-1:0] m_axi_wstrb,
    output logic                    m_axi_wlast,
    input  logic                    m_axi_bvalid,
    output logic                    m_axi_bready,
    input  logic [    AXI_ID_W-1:0] m_axi_bid,
    input  logic [             1:0] m_axi_bresp
);

  localparam logic [AXI_ID_W-1:0] WRITE_ID = AXI_ID_W'(1);
  localparam logic [2:0] BEAT_SIZE = 3'($clog2(AXI_DATA_W / 8));
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_NORMAL = 4'b0010;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam int unsigned RECORD_SHIFT = $clog2(RECORD_BEATS * AXI_DATA_W / 8);
  localparam int unsigned BEAT_IDX_W = $clog2(RECORD_BEATS);

  typedef enum logic [2:0] {
    WR_IDLE   = 3'd0,
    WR_BUILD  = 3'd1,
    WR_WAIT   = 3'd2,
    WR_SEND   = 3'd3,
    WR_RESP   = 3'd4,
    WR_HALT   = 3'd5,
    WR_RETIRE = 3'd6
  } wr_state_e;

  wr_state_e                                            state_q;
  logic              [RECORD_BEATS-1:0][AXI_DATA_W-1:0] record_q;
  logic              [RECORD_BEATS-1:0][AXI_DATA_W-1:0] record_next;
  logic                                                 solve_q;
  logic              [  AXI_ADDR_W-1:0]                 awaddr_q;
  logic                                                 awvalid_q;
  logic                                                 issue_q;
  logic                                                 issued_once_q;
  logic              [  BEAT_IDX_W-1:0]                 beat_q;
  logic                                                 wvalid_q;
  logic                                                 full_seen_q;
  logic              [      RING_W-1:0]                 occupancy_q;

  logic              [      RING_W-1:0]                 head_q;
  logic              [      RING_W-1:0]                 full_events_q;
  logic              [      RING_W-1:0]                 stall_cycles_q;
  logic              [      RING_W-1:0]                 drops_q;
  logic                                                 write_err_q;
  logic                                                 drop_q;

  logic                                                 fifo_valid;
  logic              [             1:0]                 fifo_count;
  logic                                                 fifo_pop;
  sdw_track_result_t                                    fifo_entry;
  sdw_result_t                                          fifo_result;
  sdw_track_fields_t                                    fifo_fields;
  logic                                                 head_solve;
  logic                                                 head_ready;
  logic                                                 ring_full;
  logic              [      RING_W-1:0]                 ring_size;
  logic              [      RING_W-1:0]                 slot_mask;
  logic                                                 aw_done;
  logic                                                 w_done;

  // Hold results until their job reaches the head
  sdw_fifo #(
      .T    (sdw_track_result_t),
      .DEPTH(2)
  ) u_result_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (sched_all_abort),
      .in_valid (track_wr_valid),
      .in_ready (wr_track_ready),
      .in_data  (track_wr_result),
      .out_valid(fifo_valid),
      .out_ready(fifo_pop),
      .out_data (fifo_entry),
      .count    (fifo_count)
  );

  assign fifo_pop = (issue_q || drop_q) && solve_q;
  assign fifo_result = fifo_entry.result;
  assign fifo_fields = fifo_entry.fields;

  // Decide whether the head job has its record content
  assign head_solve = sched_wr_head_stat.state == JOB_SOLVE;
  assign head_ready = sched_wr_head_valid &&
      (sched_wr_head_stat.state == JOB_FINAL ||
       (head_solve && sched_wr_head_stat.ctx_written && fifo_valid));

  // Build the record beats
  always_comb begin
    logic [SRC_W-1:0] n_src;
    n_src                = head_solve ? fifo_result.n_src : '0;
    record_next          = '0;

    record_next[0][15:0] = sched_wr_head_desc.seq;
    if (head_solve) begin
      record_next[0][23:16] = (n_src == '0) ? ST_NO_SOURCE : ST_OK;
    end else begin
      record_next[0][23:16] = sched_wr_head_stat.status;
    end
    record_next[0][25:24] = n_src;
    record_next[0][28:26] = sched_wr_head_stat.n_snap;
    record_next[0][REC_CTX_RESTART_BIT] = sched_wr_head_stat.ctx_restart;
    record_next[0][REC_CTX_WRITTEN_BIT] = sched_wr_head_stat.ctx_written;
    record_next[0][REC_CTX_LOOKUP_BIT] = sched_wr_head_stat.ctx_lookup;
    record_next[0][REC_DUAL_BIT] = sched_wr_head_stat.dual;
    record_next[0][REC_REF_OUTSIDE_BIT] = sched_wr_head_stat.ref_outside;
    record_next[0][31]    = sched_wr_head_desc.bank;
    record_next[0][47:32] = sched_wr_head_desc.epoch;
    record_next[0][53:48] = sched_wr_head_desc.hdr.channel;
    record_next[0][58:54] = sched_wr_head_desc.hdr.cte_len;
    record_next[0][59]    = sched_wr_head_desc.hdr.slot_2us;

    record_next[1][47:0]  = sched_wr_head_desc.hdr.dev_addr;
    record_next[1][63:48] = sched_wr_head_stat.offset_step;

    record_next[2][31:0]  = sched_wr_head_desc.hdr.timestamp;
    record_next[2][47:32] = sched_wr_head_stat.count;

    if (head_solve) begin
      for (int p = 0; p < MAX_SRC; p++) begin
        if (SRC_W'(p) < n_src) begin
          record_next[3+p][11:0]  = fifo_result.peak[p].az;
          record_next[3+p][25:16] = fifo_result.peak[p].el;
          record_next[3+p][63:32] = fifo_result.peak[p].cost;
        end
      end
      record_next[6][15:0]  = fifo_result.quality.log2_lmax;
      record_next[6][31:16] = fifo_result.quality.log2_lnext;
      record_next[6][47:32] = fifo_result.quality.log2_noise;
      record_next[6][63:48] = fifo_result.quality.mdl_margin;
    end

    // Add the track fields of a solve record
    if (head_solve) begin
      record_next[7][REC7_AZ_LSB+:AZ_W] = fifo_fields.az;
      record_next[7][REC7_EL_LSB+:EL_W] = fifo_fields.el;
      record_next[7][REC7_STATE_LSB+:$bits(sdw_track_state_e)] = fifo_fields.state;
      record_next[7][REC7_PEAK_LSB+:SRC_W] = fifo_fields.peak;
      record_next[7][REC7_UPDATES_LSB+:TRACK_UPDATES_W] = fifo_fields.updates;
      record_next[7][REC7_RESIDUAL_LSB+:TRACK_RESIDUAL_W] = fifo_fields.residual;
    end
  end

  // Work out ring room from a registered occupancy
  assign ring_size = RING_W'(1) << cfg_wr_ring.size_log2;
  assign slot_mask = ring_size - 1'b1;
  assign ring_full = occupancy_q >= ring_size;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupancy_q <= '0;
    end else begin
      occupancy_q <= head_q - cfg_wr_ring.tail;
    end
  end

  assign aw_done = !awvalid_q || m_axi_awready;
  assign w_done  = wvalid_q && m_axi_wready && beat_q == BEAT_IDX_W'(RECORD_BEATS - 1);

  // Step through one record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= WR_IDLE;
      solve_q        <= 1'b0;
      awvalid_q      <= 1'b0;
      issue_q        <= 1'b0;
      issued_once_q  <= 1'b0;
      wvalid_q       <= 1'b0;
      beat_q         <= '0;
      full_seen_q    <= 1'b0;
      head_q         <= '0;
      full_events_q  <= '0;
      stall_cycles_q <= '0;
      drops_q        <= '0;
      write_err_q    <= 1'b0;
      drop_q         <= 1'b0;
    end else begin
      issue_q <= 1'b0;
      drop_q  <= 1'b0;
      unique case (state_q)
        WR_IDLE: begin
          if (head_ready && !sched_all_abort) begin
            solve_q       <= head_solve;
            full_seen_q   <= 1'b0;
            issued_once_q <= 1'b0;
            state_q       <= WR_BUILD;
          end
        end
        WR_BUILD: begin
          state_q <= sched_all_abort ? WR_IDLE : WR_WAIT;
        end
        WR_WAIT: begin
          if (sched_all_abort && !issued_once_q) begin
            state_q <= WR_IDLE;
          end else if (!ring_full) begin
            awvalid_q     <= 1'b1;
            wvalid_q      <= 1'b1;
            beat_q        <= '0;
            issue_q       <= !issued_once_q;
            issued_once_q <= 1'b1;
            state_q       <= WR_SEND;
          end else if (cfg_wr_ring.drop_mode) begin
            drops_q <= drops_q + 1'b1;
            drop_q  <= 1'b1;
            state_q <= WR_RETIRE;
          end else begin
            stall_cycles_q <= stall_cycles_q + 1'b1;
            if (!full_seen_q) begin
              full_events_q <= full_events_q + 1'b1;
              full_seen_q   <= 1'b1;
            end
          end
        end
        WR_SEND: begin
          if (awvalid_q && m_axi_awready) begin
            awvalid_q <= 1'b0;
          end
          if (wvalid_q && m_axi_wready) begin
            beat_q <= beat_q + 1'b1;
            if (beat_q == BEAT_IDX_W'(RECORD_BEATS - 1)) begin
              wvalid_q <= 1'b0;
            end
          end
          if (aw_done && (!wvalid_q || w_done)) begin
            state_q <= WR_RESP;
          end
        end
        WR_RESP: begin
          if (m_axi_bvalid) begin
            if (m_axi_bresp == RESP_OKAY) begin
              head_q  <= head_q + 1'b1;
              state_q <= WR_RETIRE;
            end else begin
              write_err_q <= 1'b1;
              state_q     <= WR_HALT;
            end
          end
        end
        WR_HALT: begin
          if (cfg_wr_clear_err) begin
            write_err_q <= 1'b0;
            state_q     <= WR_WAIT;
          end
        end
        WR_RETIRE: begin
          state_q <= WR_IDLE;
        end
        default: begin
          state_q <= WR_IDLE;
        end
      endcase
    end
  end

  // Capture the record and its address
  always_ff @(posedge clk) begin
    if (state_q == WR_IDLE && head_ready) begin
      record_q <= record_next;
    end
    if (state_q == WR_BUILD) begin
      awaddr_q <= cfg_wr_ring.base + (AXI_ADDR_W'(head_q & slot_mask) << RECORD_SHIFT);
    end
  end

  assign wr_sched_issue           = issue_q;
  assign wr_sched_retire          = state_q == WR_RETIRE;
  assign wr_cfg_drop              = drop_q;

  assign wr_cfg_stat.head         = head_q;
  assign wr_cfg_stat.full_events  = full_events_q;
  assign wr_cfg_stat.stall_cycles = stall_cycles_q;
  assign wr_cfg_stat.drops        = drops_q;
  assign wr_cfg_stat.write_err    = write_err_q;

  // Drive the write channels
  assign m_axi_awvalid            = awvalid_q;
  assign m_axi_awid               = WRITE_ID;
  assign m_axi_awaddr             = awaddr_q;
  assign m_axi_awlen              = AXI_LEN_W'(RECORD_BEATS - 1);
  assign m_axi_awsize             = BEAT_SIZE;
  assign m_axi_awburst            = BURST_INCR;
  assign m_axi_awcache            = CACHE_NORMAL;
  assign m_axi_awprot             = '0;
  assign m_axi_wvalid             = wvalid_q;
  assign m_axi_wdata              = record_q[beat_q];
  assign m_axi_wstrb              = '1;
  assign m_axi_wlast              = beat_q == BEAT_IDX_W'(RECORD_BEATS - 1);
  assign m_axi_bready             = state_q == WR_RESP;

  logic unused_inputs;
  assign unused_inputs = ^{m_axi_bid, sched_wr_head_slot, sched_wr_head_desc.param, cfg_wr_ring.watermark,
                           fifo_result.tag, fifo_count};

endmodule
