// Register file and bank checker

module sdw_cfg_chk
  import sdw_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             psel,
    input logic                             penable,
    input logic                             pready,
    input logic                             m_axi_arvalid,
    input logic                             m_axi_arready,
    input logic            [AXI_ADDR_W-1:0] m_axi_araddr,
    input logic            [ AXI_LEN_W-1:0] m_axi_arlen,
    input logic                             m_axi_rvalid,
    input logic                             m_axi_rready,
    input logic                             m_axi_rlast,
    input sdw_sched_stat_t                  sched_cfg_stat,
    input sdw_bank_tab_t   [   N_BANKS-1:0] cfg_all_tab,
    input logic                             drift_cfg_cal_valid,
    input sdw_cal_req_t                     drift_cfg_cal_req,
    input sdw_bank_state_e [   N_BANKS-1:0] bank_state_q,
    input logic                             active_valid_q,
    input logic                             active_bank_q,
    input logic            [   EPOCH_W-1:0] epoch_q,
    input logic                             hold_q,
    input logic                             abort_q,
    input logic                             commit_pending_q,
    input logic                             commit_bank_q,
    input logic                             ctrl_enable
);

  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;

  logic banks_ok;
  logic busy_ok;
  logic commit_ok;
  logic [12:0] burst_end;
  int unsigned r_beats_q;
  int unsigned burst_lens_q[$];

  assign burst_end = 13'(m_axi_araddr[11:0]) + 13'((32'(m_axi_arlen) + 1) * BEAT_BYTES);

  // Work out the bank invariants
  always_comb begin
    int unsigned active_count;
    active_count = 0;
    busy_ok = 1'b1;
    for (int b = 0; b < N_BANKS; b++) begin
      if (bank_state_q[b] == BANK_ACTIVE) begin
        active_count++;
      end
      if (sched_cfg_stat.bank_busy[b]) begin
        busy_ok = busy_ok && (bank_state_q[b] == BANK_ACTIVE || bank_state_q[b] == BANK_DRAINING);
      end
    end
    banks_ok = (active_count == (active_valid_q ? 1 : 0)) &&
        (!active_valid_q || bank_state_q[active_bank_q] == BANK_ACTIVE);
    commit_ok = !commit_pending_q ||
        bank_state_q[commit_bank_q] == BANK_READY || bank_state_q[commit_bank_q] == BANK_LOADING;
  end

`ifdef FORMAL
  // No job reads two epochs
  always @(posedge clk) if (rst_n) assert (busy_ok);
  always @(posedge clk) if (rst_n) assert (banks_ok);
  always @(posedge clk) if (rst_n) assert (commit_ok);
  always @(posedge clk) if (rst_n) assert (!hold_q || !sched_cfg_stat.granted);
`else
  // No job reads two epochs
  a_busy_bank :
  assert property (@(posedge clk) disable iff (!rst_n) busy_ok)
  else $error("a bank with jobs in flight is neither ACTIVE nor DRAINING");

  a_banks :
  assert property (@(posedge clk) disable iff (!rst_n) banks_ok)
  else $error("active bank and bank states disagree");

  a_commit_bank :
  assert property (@(posedge clk) disable iff (!rst_n) commit_ok)
  else $error("pending commit of a bank that is neither LOADING nor READY");

  a_hold_blocks :
  assert property (@(posedge clk) disable iff (!rst_n) hold_q |-> !sched_cfg_stat.granted)
  else $error("grant during a commit hold");

  // Hold packets back only for a loaded bank
  a_hold_ready_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_q |-> commit_pending_q && bank_state_q[commit_bank_q] == BANK_READY)
  else $error("commit hold without a pending commit of a READY bank");

  a_hold_rises :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_pending_q && bank_state_q[commit_bank_q] == BANK_READY &&
      !(hold_q && !sched_cfg_stat.pkt_open) |=> hold_q)
  else $error("commit hold did not rise for a READY bank");

  // Stop granting from an abort to the next ENABLE
  a_abort_disables :
  assert property (@(posedge clk) disable iff (!rst_n) abort_q |-> !ctrl_enable)
  else $error("ENABLE still set in the cycle after an abort");

  a_flip_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      epoch_q
  ) |-> $past(
      hold_q && !sched_cfg_stat.pkt_open
  ))
  else $error("epoch changed inside a packet");

  for (genvar b = 0; b < N_BANKS; b++) begin : g_bank
    a_table_frozen :
    assert property (@(posedge clk) disable iff (!rst_n) $changed(
        cfg_all_tab[b]
    ) |-> $past(
        bank_state_q[b] == BANK_LOADING
    ))
    else $error("tables of bank %0d changed outside a load", b);
  end

  a_cal_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      drift_cfg_cal_valid |-> bank_state_q[drift_cfg_cal_req.bank] != BANK_LOADING)
  else $error("calibration read of a bank being loaded");

  a_abort_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) abort_q |=> !abort_q)
  else $error("abort longer than one cycle");

  // Follow the APB4 handshake
  a_pready :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable)
  else $error("PREADY outside an access phase");

  // Keep AXI4 reads legal
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ))
  else $error("AR changed before ready");

  a_ar_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> burst_end <= 13'(PAGE_BYTES) && m_axi_arlen < 16)
  else $error("read burst crosses 4 KB or is too long");

  a_rlast :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid && m_axi_rready && burst_lens_q.size() != 0 |->
      m_axi_rlast == (r_beats_q + 1 == burst_lens_q[0]))
  else $error("RLAST does not match the burst length");

  // Track read burst lengths for the RLAST check
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_beats_q <= 0;
      burst_lens_q.delete();
    end else begin
      if (m_axi_arvalid && m_axi_arready) begin
        burst_lens_q.push_back(int'(m_axi_arlen) + 1);
      end
      if (m_axi_rvalid && m_axi_rready && burst_lens_q.size() != 0) begin
        if (r_beats_q + 1 == burst_lens_q[0]) begin
          r_beats_q <= 0;
          void'(burst_lens_q.pop_front());
        end else begin
          r_beats_q <= r_beats_q + 1;
        end
      end
    end
  end
`endif

endmodule

bind sdw_cfg sdw_cfg_chk u_sdw_cfg_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .psel               (psel),
    .penable            (penable),
    .pready             (pready),
    .m_axi_arvalid      (m_axi_arvalid),
    .m_axi_arready      (m_axi_arready),
    .m_axi_araddr       (m_axi_araddr),
    .m_axi_arlen        (m_axi_arlen),
    .m_axi_rvalid       (m_axi_rvalid),
    .m_axi_rready       (m_axi_rready),
    .m_axi_rlast        (m_axi_rlast),
    .sched_cfg_stat     (sched_cfg_stat),
    .cfg_all_tab        (cfg_all_tab),
    .drift_cfg_cal_valid(drift_cfg_cal_valid),
    .drift_cfg_cal_req  (drift_cfg_cal_req),
    .bank_state_q       (bank_state_q),
    .active_valid_q     (active_valid_q),
    .active_bank_q      (active_bank_q),
    .epoch_q            (epoch_q),
    .hold_q             (hold_q),
    .abort_q            (abort_q),
    .commit_pending_q   (commit_pending_q),
    .commit_bank_q      (commit_bank_q),
    .ctrl_enable        (ctrl_q[0])
);
