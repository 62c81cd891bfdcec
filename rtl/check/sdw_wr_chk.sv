// Ring writer checker

module sdw_wr_chk
  import sdw_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           sched_all_abort,
    input logic                           sched_wr_head_valid,
    input logic          [     JOB_W-1:0] sched_wr_head_slot,
    input sdw_job_desc_t                  sched_wr_head_desc,
    input sdw_job_stat_t                  sched_wr_head_stat,
    input logic                           wr_sched_issue,
    input logic                           wr_sched_retire,
    input sdw_ring_cfg_t                  cfg_wr_ring,
    input logic                           wr_cfg_drop,
    input logic                           m_axi_awvalid,
    input logic                           m_axi_awready,
    input logic          [AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic                           m_axi_wvalid,
    input logic                           m_axi_wready,
    input logic          [AXI_DATA_W-1:0] m_axi_wdata,
    input logic                           m_axi_wlast,
    input logic                           m_axi_bvalid,
    input logic                           m_axi_bready,
    input logic          [           1:0] m_axi_bresp,
    input logic          [    RING_W-1:0] head_q,
    input logic                           head_ready,
    input logic                           head_solve,
    input logic          [           2:0] state_q,
    input sdw_result_t                    fifo_result,
    input logic          [AXI_DATA_W-1:0] record_word0,
    input logic          [AXI_DATA_W-1:0] record_word7
);

  localparam logic [2:0] STATE_IDLE = 3'd0;
  localparam logic [1:0] RESP_OKAY = 2'b00;

  logic [RING_W-1:0] ring_size;
  logic [RING_W-1:0] occupancy;
  logic [       1:0] done_q;
  logic [       1:0] done_now;
  logic [       3:0] beats_q;
  logic              b_okay;
  logic              pairing_ok;

  assign ring_size = RING_W'(1) << cfg_wr_ring.size_log2;
  assign occupancy = head_q - cfg_wr_ring.tail;
  assign b_okay = m_axi_bvalid && m_axi_bready && m_axi_bresp == RESP_OKAY;
  assign done_now = done_q + 2'(b_okay || wr_cfg_drop);
  assign pairing_ok = !(state_q == STATE_IDLE && head_ready && head_solve) ||
      (fifo_result.tag.slot == sched_wr_head_slot &&
       fifo_result.tag.seq == sched_wr_head_desc.seq[SEQ_TAG_W-1:0]);

  // Count completions since the last retirement
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q  <= '0;
      beats_q <= '0;
    end else begin
      done_q <= wr_sched_retire ? '0 : done_now;
      if (m_axi_wvalid && m_axi_wready) begin
        beats_q <= m_axi_wlast ? '0 : beats_q + 1'b1;
      end
    end
  end

`ifdef FORMAL
  // Ring pointers never overrun
  always @(posedge clk) if (rst_n) assert (occupancy <= ring_size);

  // One record per retirement
  always @(posedge clk) if (rst_n) assert (done_now <= 2'd1);
  always @(posedge clk) if (rst_n) assert (!wr_sched_retire || done_now == 2'd1);
`else
  // Ring pointers never overrun
  a_ring_bound :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy <= ring_size)
  else $error("ring occupancy %0d above size %0d", occupancy, ring_size);

  a_head_okay :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(head_q) |-> $past(b_okay))
  else $error("HEAD moved without an OKAY response");

  a_issue_room :
  assert property (@(posedge clk) disable iff (!rst_n) wr_sched_issue |-> $past(
      occupancy < ring_size
  ))
  else $error("record issued into a full ring");

  // One record per retirement
  a_one_done :
  assert property (@(posedge clk) disable iff (!rst_n) done_now <= 2'd1)
  else $error("two records written for one job");

  a_retire_done :
  assert property (@(posedge clk) disable iff (!rst_n) wr_sched_retire |-> done_now == 2'd1)
  else $error("job retired without a written or dropped record");

  // Pair results with the head job
  a_pairing :
  assert property (@(posedge clk) disable iff (!rst_n) pairing_ok)
  else $error("result tag does not match the head job");

  a_no_issue_on_abort :
  assert property (@(posedge clk) disable iff (!rst_n) wr_sched_issue |-> !$past(sched_all_abort))
  else $error("record issued after an abort pulse");

  // Keep AXI4 write channels stable
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ))
  else $error("AW changed before ready");

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wlast
  ))
  else $error("W changed before ready");

  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid |-> m_axi_wlast == (beats_q == 4'(RECORD_BEATS - 1)))
  else $error("WLAST not on beat 8");

  a_aw_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> m_axi_awaddr[5:0] == '0)
  else $error("record address not 64-byte aligned");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {m_axi_awvalid, m_axi_wvalid, m_axi_bready, wr_sched_issue, wr_sched_retire}
  ))
  else $error("writer control is X");

  // Write the flags of the head job
  a_record_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_sched_issue |-> record_word0[REC_DUAL_BIT] == sched_wr_head_stat.dual &&
      record_word0[REC_REF_OUTSIDE_BIT] == sched_wr_head_stat.ref_outside)
  else $error("record flags differ from the head job");

  // Keep beat 7 zero outside solve records
  a_beat7_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_sched_issue && record_word0[23:16] != ST_OK && record_word0[23:16] != ST_NO_SOURCE |->
      record_word7 == '0)
  else $error("beat 7 of a record of status %h is not zero", record_word0[23:16]);

  // Expect no track fields without a peak
  a_beat7_no_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_sched_issue && record_word0[23:16] == ST_NO_SOURCE |-> record_word7 == '0)
  else $error("beat 7 of a no-source record is not zero");
`endif

endmodule

bind sdw_wr sdw_wr_chk u_sdw_wr_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .sched_all_abort    (sched_all_abort),
    .sched_wr_head_valid(sched_wr_head_valid),
    .sched_wr_head_slot (sched_wr_head_slot),
    .sched_wr_head_desc (sched_wr_head_desc),
    .sched_wr_head_stat (sched_wr_head_stat),
    .wr_sched_issue     (wr_sched_issue),
    .wr_sched_retire    (wr_sched_retire),
    .cfg_wr_ring        (cfg_wr_ring),
    .wr_cfg_drop        (wr_cfg_drop),
    .m_axi_awvalid      (m_axi_awvalid),
    .m_axi_awready      (m_axi_awready),
    .m_axi_awaddr       (m_axi_awaddr),
    .m_axi_wvalid       (m_axi_wvalid),
    .m_axi_wready       (m_axi_wready),
    .m_axi_wdata        (m_axi_wdata),
    .m_axi_wlast        (m_axi_wlast),
    .m_axi_bvalid       (m_axi_bvalid),
    .m_axi_bready       (m_axi_bready),
    .m_axi_bresp        (m_axi_bresp),
    .head_q             (head_q),
    .head_ready         (head_ready),
    .head_solve         (head_solve),
    .state_q            (state_q),
    .fifo_result        (fifo_result),
    .record_word0       (record_q[0]),
    .record_word7       (record_q[7])
);
