// Register file and bank checker

module sdw_cfg_chk
  import sdw_pkg::*;
#(
    parameter int unsigned IMAGE_BEATS      = IMG_BEATS,
    parameter int unsigned IMAGE_DUAL_BEATS = IMG_DUAL_BEATS
) (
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
    input logic            [AXI_DATA_W-1:0] m_axi_rdata,
    input logic            [           1:0] m_axi_rresp,
    input sdw_sched_stat_t                  sched_cfg_stat,
    input sdw_ctrl_t                        cfg_sched_ctrl,
    input sdw_bank_tab_t   [   N_BANKS-1:0] cfg_all_tab,
    input sdw_bank_dual_t  [   N_BANKS-1:0] cfg_all_dual,
    input logic                             load_start,
    input logic                             load_done,
    input logic                             load_fail,
    input logic            [AXI_ADDR_W-1:0] load_addr,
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
    input logic            [APB_DATA_W-1:0] bank_status,
    input logic                             ctrl_enable
);

  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam int unsigned STATUS_LOAD_BUSY = 12;

  logic banks_ok;
  logic busy_ok;
  logic commit_ok;
  logic load_busy_ok;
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

  // Compare LOAD_BUSY with the bank states of the same read
  assign load_busy_ok = bank_status[STATUS_LOAD_BUSY] ||
      !(bank_status[2:0] == 3'(BANK_LOADING) || bank_status[6:4] == 3'(BANK_LOADING));

`ifdef FORMAL
  // No job reads two epochs
  always @(posedge clk) if (rst_n) assert (busy_ok);
  always @(posedge clk) if (rst_n) assert (banks_ok);
  always @(posedge clk) if (rst_n) assert (commit_ok);
  always @(posedge clk) if (rst_n) assert (!hold_q || !sched_cfg_stat.granted);

  // Show the loader busy while a bank is LOADING
  always @(posedge clk) if (rst_n) assert (load_busy_ok);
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

  // Show the loader busy while a bank is LOADING
  a_load_busy_reported :
  assert property (@(posedge clk) disable iff (!rst_n) load_busy_ok)
  else $error("BANK_STATUS shows LOAD_BUSY 0 with a bank LOADING");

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

  // Keep the DUAL bit and polarizations of a bank in use
  for (genvar b = 0; b < N_BANKS; b++) begin : g_dual
    a_dual_frozen :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_state_q[b] == BANK_ACTIVE || bank_state_q[b] == BANK_DRAINING |=> $stable(
        cfg_all_dual[b]
    ))
    else $error("DUAL or polarization bits of bank %0d changed while in use", b);

    a_dual_loaded :
    assert property (@(posedge clk) disable iff (!rst_n) $changed(
        cfg_all_dual[b]
    ) |-> $past(
        bank_state_q[b] == BANK_LOADING
    ))
    else $error("DUAL or polarization bits of bank %0d changed outside a load", b);

    a_single_pol :
    assert property (@(posedge clk) disable iff (!rst_n)
        !cfg_all_dual[b].dual |-> cfg_all_dual[b].pol == '0)
    else $error("single bank %0d shows a polarization 1 port", b);
  end

  a_active_dual :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_valid_q |-> cfg_sched_ctrl.dual == cfg_all_dual[active_bank_q].dual)
  else $error("DUAL to the job table differs from the active bank");

  // Read polarization 1 only from a dual bank
  a_cal_pol_dual :
  assert property (@(posedge clk) disable iff (!rst_n)
      drift_cfg_cal_valid && drift_cfg_cal_req.addr[CAL_ADDR_W-1] |->
      cfg_all_dual[drift_cfg_cal_req.bank].dual)
  else $error("calibration read of polarization 1 from a single bank");

  // Follow each load: beats requested, and DUAL of its control word
  logic                         load_on_q;
  logic                         load_seen_q;
  logic                         load_dual_q;
  int unsigned                  load_beats_q;
  int unsigned                  load_limit;
  logic        [AXI_ADDR_W-1:0] load_base_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_on_q    <= 1'b0;
      load_seen_q  <= 1'b0;
      load_dual_q  <= 1'b0;
      load_beats_q <= 0;
    end else if (load_start) begin
      load_base_q  <= load_addr;
      load_on_q    <= 1'b1;
      load_seen_q  <= 1'b0;
      load_dual_q  <= 1'b0;
      load_beats_q <= 0;
    end else begin
      if (m_axi_arvalid && m_axi_arready) begin
        load_beats_q <= load_beats_q + int'(m_axi_arlen) + 1;
      end
      if (m_axi_rvalid && m_axi_rready && load_on_q && !load_seen_q) begin
        load_seen_q <= 1'b1;
        load_dual_q <= m_axi_rdata[IMG_DUAL_BIT] && m_axi_rresp == RESP_OKAY;
      end
      if (load_done || load_fail) begin
        load_on_q <= 1'b0;
      end
    end
  end

  assign load_limit = (load_seen_q && load_dual_q) ? IMAGE_DUAL_BEATS : IMAGE_BEATS;

  a_load_bound :
  assert property (@(posedge clk) disable iff (!rst_n) load_beats_q <= load_limit)
  else $error("%0d beats requested for an image of at most %0d", load_beats_q, load_limit);

  a_load_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_done |-> load_seen_q && load_beats_q == load_limit)
  else $error("load done after %0d beats, the image has %0d", load_beats_q, load_limit);

  a_load_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_araddr >= load_base_q &&
      m_axi_araddr + AXI_ADDR_W'((32'(m_axi_arlen) + 1) * BEAT_BYTES) <=
      load_base_q + AXI_ADDR_W'(load_limit * BEAT_BYTES))
  else $error("read burst at %h outside the image", m_axi_araddr);

  // Dual and release 1.0 loads, polarization 1 reads, mode changes with jobs in flight
  logic flip;
  logic commit_dual;

  assign flip = hold_q && !sched_cfg_stat.pkt_open;
  assign commit_dual = cfg_all_dual[commit_bank_q].dual;

  c_dual_load :
  cover property (@(posedge clk) disable iff (!rst_n) load_done && load_dual_q);

  c_single_load :
  cover property (@(posedge clk) disable iff (!rst_n)
      load_done && !load_dual_q && load_beats_q == IMAGE_BEATS);

  c_cal_pol1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      drift_cfg_cal_valid && drift_cfg_cal_req.addr[CAL_ADDR_W-1]);

  c_commit_single_to_dual :
  cover property (@(posedge clk) disable iff (!rst_n)
      flip && active_valid_q && !cfg_sched_ctrl.dual && commit_dual && sched_cfg_stat.jobs != '0);

  c_commit_dual_to_single :
  cover property (@(posedge clk) disable iff (!rst_n)
      flip && active_valid_q && cfg_sched_ctrl.dual && !commit_dual && sched_cfg_stat.jobs != '0);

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

bind sdw_cfg sdw_cfg_chk #(
    .IMAGE_BEATS     (IMAGE_BEATS),
    .IMAGE_DUAL_BEATS(IMAGE_DUAL_BEATS)
) u_sdw_cfg_chk (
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
    .m_axi_rdata        (m_axi_rdata),
    .m_axi_rresp        (m_axi_rresp),
    .sched_cfg_stat     (sched_cfg_stat),
    .cfg_sched_ctrl     (cfg_sched_ctrl),
    .cfg_all_tab        (cfg_all_tab),
    .cfg_all_dual       (cfg_all_dual),
    .load_start         (load_start),
    .load_done          (load_done),
    .load_fail          (load_fail),
    .load_addr          ({load_addr_q, 3'b000}),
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
    .bank_status        (bank_status),
    .ctrl_enable        (ctrl_q[0])
);
