// Register file, banks and loader

module sdw_cfg
  import sdw_pkg::*;
#(
    parameter int unsigned IMAGE_BEATS      = IMG_BEATS,
    parameter int unsigned IMAGE_DUAL_BEATS = IMG_DUAL_BEATS
) (
    input logic clk,
    input logic rst_n,
    input logic sched_all_abort,

    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [  APB_ADDR_W-1:0] paddr,
    input  logic [  APB_DATA_W-1:0] pwdata,
    input  logic [APB_DATA_W/8-1:0] pstrb,
    input  logic [             2:0] pprot,
    output logic                    pready,
    output logic [  APB_DATA_W-1:0] prdata,
    output logic                    pslverr,

    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [ AXI_LEN_W-1:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic [           3:0] m_axi_arcache,
    output logic [           2:0] m_axi_arprot,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,

    output sdw_ctrl_t       cfg_sched_ctrl,
    input  sdw_sched_stat_t sched_cfg_stat,

    output sdw_bank_tab_t  [N_BANKS-1:0] cfg_all_tab,
    output sdw_bank_dual_t [N_BANKS-1:0] cfg_all_dual,

    input  logic          drift_cfg_cal_valid,
    input  sdw_cal_req_t  drift_cfg_cal_req,
    output sdw_cal_coef_t cfg_drift_cal_coef,

    output logic cfg_ctx_epoch_wrap,
    output logic cfg_ctx_epoch_zero,
    output logic cfg_track_epoch_wrap,

    output sdw_ring_cfg_t  cfg_wr_ring,
    input  sdw_ring_stat_t wr_cfg_stat,
    output logic           cfg_wr_clear_err,
    input  logic           wr_cfg_drop,

    output logic irq
);

  localparam int unsigned BEAT_IDX_W = $clog2(IMG_DUAL_BEATS);
  localparam int unsigned IRQ_W = 8;
  localparam int unsigned RING_ALIGN = 6;
  localparam int unsigned LOAD_ALIGN = 3;
  localparam int unsigned ADDR_LO_W = 32;
  localparam int unsigned ADDR_HI_W = AXI_ADDR_W - ADDR_LO_W;

  // Reset values of the parameter registers
  localparam logic [FORGET_W-1:0] FORGET_RESET = 4'd3;
  localparam logic [COUNT_W-1:0] MIN_COUNT_RESET = 16'h0100;
  localparam logic [AGE_W-1:0] AGE_RESET = 30'h000F_4240;
  localparam logic [LOG2_W-1:0] THRESHOLD_RESET = 16'h0352;
  localparam logic [LOG2_W-1:0] SPREAD_GAIN_RESET = 16'h01A0;
  localparam logic [POWER_W-1:0] POWER_MIN_RESET = 32'h0000_0100;
  localparam logic [PHASE_W-1:0] OFFSET_MAX_RESET = 16'h2666;
  localparam logic [RATIO_W-1:0] COHERENCE_RESET = 16'h8000;

  // Reset values of the tracking registers
  localparam logic [TRACK_COEF_W-1:0] TRACK_ALPHA_RESET = 8'h40;
  localparam logic [TRACK_COEF_W-1:0] TRACK_BETA_RESET = 8'h10;
  localparam logic [TRACK_GATE_W-1:0] TRACK_GATE_RESET = 16'h1000;
  localparam logic [TRACK_MISSES_W-1:0] TRACK_MISSES_RESET = 4'd3;
  localparam logic [TS_W-1:0] TRACK_TIMEOUT_RESET = 32'h001E_8480;
  localparam logic [TRACK_DT_MIN_W-1:0] TRACK_DT_MIN_RESET = 24'h00_2710;
  localparam logic [TRACK_HORIZON_W-1:0] TRACK_HORIZON_RESET = 24'h0F_4240;

  // CTRL fields
  localparam int unsigned CTRL_ENABLE = 0;
  localparam int unsigned CTRL_DRAIN = 1;
  localparam int unsigned CTRL_FORCE_ACC = 2;
  localparam int unsigned CTRL_THRESH = 3;
  localparam int unsigned CTRL_DROP = 4;
  localparam int unsigned CTRL_W = 5;

  // IRQ_STATUS bits
  localparam int unsigned IRQ_WATERMARK = 0;
  localparam int unsigned IRQ_LOAD_DONE = 1;
  localparam int unsigned IRQ_LOAD_ERR = 2;
  localparam int unsigned IRQ_COMMIT_DONE = 3;
  localparam int unsigned IRQ_COMMIT_ERR = 4;
  localparam int unsigned IRQ_DRAINED = 5;
  localparam int unsigned IRQ_WRITE_ERR = 6;
  localparam int unsigned IRQ_DROP = 7;

  localparam logic [1:0] CAUSE_REFUSED = 2'd1;

  typedef enum logic [1:0] {
    FE_IDLE = 2'd0,
    FE_ACT  = 2'd1,
    FE_RESP = 2'd2
  } fe_state_e;

  // APB front end
  fe_state_e                                 fe_state_q;
  logic            [         APB_ADDR_W-1:0] req_addr_q;
  logic                                      req_write_q;
  logic            [         APB_DATA_W-1:0] req_data_q;
  logic            [       APB_DATA_W/8-1:0] req_strb_q;
  logic            [             RING_W-1:0] tail_delta_q;
  logic            [         APB_DATA_W-1:0] prdata_q;
  logic                                      pready_q;
  logic                                      pslverr_q;

  // Registers
  logic            [             CTRL_W-1:0] ctrl_q;
  logic            [              IRQ_W-1:0] irq_enable_q;
  logic            [              IRQ_W-1:0] irq_status_q;
  logic            [AXI_ADDR_W-1:LOAD_ALIGN] load_addr_q;
  logic                                      load_sel_q;
  logic            [AXI_ADDR_W-1:RING_ALIGN] ring_base_q;
  logic            [                    4:0] ring_size_q;
  logic            [             RING_W-1:0] ring_tail_q;
  logic            [             RING_W-1:0] watermark_q;
  logic            [             RING_W-1:0] occupancy_q;
  sdw_job_param_t                            param_q;
  logic            [                   31:0] pkt_count_q;
  logic            [                   31:0] rec_count_q;
  logic            [                   31:0] err_count_q;

  // Banks and commits
  sdw_bank_state_e [            N_BANKS-1:0] bank_state_q;
  logic                                      active_valid_q;
  logic                                      active_bank_q;
  logic                                      active_dual_q;
  logic            [            EPOCH_W-1:0] epoch_q;
  logic                                      commit_pending_q;
  logic                                      commit_bank_q;
  logic                                      hold_q;
  logic                                      load_bank_q;
  logic            [                    1:0] load_cause_q;
  logic                                      abort_q;
  logic                                      clear_err_q;
  logic                                      epoch_wrap_q;
  logic                                      drained_prev_q;
  logic                                      write_err_prev_q;
  logic                                      irq_q;

  // Decoded request
  logic                                      act;
  logic                                      act_write;
  logic                                      full_word;
  logic                                      addr_ok;
  logic                                      read_only;
  logic            [         APB_DATA_W-1:0] read_data;
  logic            [         APB_DATA_W-1:0] bank_status;
  logic                                      refuse;
  logic                                      ring_idle;
  logic                                      ring_full;
  logic            [             RING_W-1:0] ring_size;
  logic                                      wr_ctrl;
  logic                                      wr_abort;
  logic                                      wr_irq_status;
  logic                                      wr_load_ctrl;
  logic                                      wr_commit;
  logic                                      load_refused;
  logic                                      commit_refused;
  logic                                      load_start;
  logic                                      commit_accept;
  logic                                      flip;
  logic            [              IRQ_W-1:0] irq_set;
  logic            [            EPOCH_W-1:0] epoch_next;

  // Loader
  logic                                      load_busy;
  logic                                      load_running;
  logic                                      load_done;
  logic                                      load_fail;
  logic            [                    1:0] load_cause;
  logic                                      beat_valid;
  logic            [         BEAT_IDX_W-1:0] beat_index;
  logic            [         AXI_DATA_W-1:0] beat_data;

  assign act = fe_state_q == FE_ACT;
  assign act_write = act && req_write_q;
  assign full_word = req_strb_q == '1;

  // Tracking parameters
  sdw_track_param_t track_q;

  // Step the APB front end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_state_q <= FE_IDLE;
      pready_q   <= 1'b0;
    end else begin
      pready_q <= (fe_state_q == FE_ACT) || (fe_state_q == FE_RESP && psel && !penable);
      unique case (fe_state_q)
        FE_IDLE: begin
          if (psel) begin
            fe_state_q <= FE_ACT;
          end
        end
        FE_ACT: begin
          fe_state_q <= FE_RESP;
        end
        FE_RESP: begin
          if (!psel || penable) begin
            fe_state_q <= FE_IDLE;
          end
        end
        default: begin
          fe_state_q <= FE_IDLE;
        end
      endcase
    end
  end

  // Capture the request
  always_ff @(posedge clk) begin
    if (fe_state_q == FE_IDLE && psel) begin
      req_addr_q   <= paddr;
      req_write_q  <= pwrite;
      req_data_q   <= pwdata;
      req_strb_q   <= pstrb;
      tail_delta_q <= pwdata - ring_tail_q;
    end
  end

  // Decode the address
  always_comb begin
    addr_ok   = 1'b1;
    read_only = 1'b0;
    read_data = '0;
    unique case (req_addr_q)
      REG_ID: begin
        read_data = SDW_ID;
        read_only = 1'b1;
      end
      REG_VERSION: begin
        read_data = SDW_VERSION;
        read_only = 1'b1;
      end
      REG_CTRL:           read_data = APB_DATA_W'(ctrl_q);
      REG_ABORT:          read_data = '0;
      REG_STATUS: begin
        read_only      = 1'b1;
        read_data[0]   = sched_cfg_stat.accepting;
        read_data[1]   = sched_cfg_stat.drained;
        read_data[2]   = sched_cfg_stat.pkt_open;
        read_data[5:3] = sched_cfg_stat.jobs;
        read_data[6]   = hold_q;
        read_data[7]   = wr_cfg_stat.write_err;
        read_data[8]   = ring_full;
        read_data[9]   = sched_cfg_stat.stopped;
      end
      REG_EPOCH: begin
        read_only = 1'b1;
        read_data = APB_DATA_W'(epoch_q);
      end
      REG_IRQ_STATUS:     read_data = APB_DATA_W'(irq_status_q);
      REG_IRQ_ENABLE:     read_data = APB_DATA_W'(irq_enable_q);
      REG_LOAD_ADDR_LO:   read_data = {load_addr_q[ADDR_LO_W-1:LOAD_ALIGN], LOAD_ALIGN'(0)};
      REG_LOAD_ADDR_HI:   read_data = APB_DATA_W'(load_addr_q[AXI_ADDR_W-1:ADDR_LO_W]);
      REG_LOAD_CTRL:      read_data = APB_DATA_W'(load_sel_q);
      REG_COMMIT:         read_data = '0;
      REG_RING_BASE_LO:   read_data = {ring_base_q[ADDR_LO_W-1:RING_ALIGN], RING_ALIGN'(0)};
      REG_RING_BASE_HI:   read_data = APB_DATA_W'(ring_base_q[AXI_ADDR_W-1:ADDR_LO_W]);
      REG_RING_SIZE:      read_data = APB_DATA_W'(ring_size_q);
      REG_RING_HEAD: begin
        read_only = 1'b1;
        read_data = wr_cfg_stat.head;
      end
      REG_RING_TAIL:      read_data = ring_tail_q;
      REG_RING_WATERMARK: read_data = watermark_q;
      REG_RING_FULL_EVENTS: begin
        read_only = 1'b1;
        read_data = wr_cfg_stat.full_events;
      end
      REG_RING_STALL_CYCLES: begin
        read_only = 1'b1;
        read_data = wr_cfg_stat.stall_cycles;
      end
      REG_RING_DROPS: begin
        read_only = 1'b1;
        read_data = wr_cfg_stat.drops;
      end
      REG_BANK_STATUS: begin
        read_only = 1'b1;
        read_data = bank_status;
      end
      REG_FORGET_SHIFT:   read_data = APB_DATA_W'(param_q.forget_shift);
      REG_MIN_COUNT:      read_data = APB_DATA_W'(param_q.min_count);
      REG_AGE_LIMIT:      read_data = APB_DATA_W'(param_q.age_limit);
      REG_THRESHOLD:      read_data = APB_DATA_W'(param_q.threshold);
      REG_POWER_MIN:      read_data = APB_DATA_W'(param_q.power_min);
      REG_OFFSET_MAX:     read_data = APB_DATA_W'(param_q.offset_max);
      REG_COHERENCE_MIN:  read_data = APB_DATA_W'(param_q.coherence_min);
      REG_SPREAD_GAIN:    read_data = APB_DATA_W'(param_q.spread_gain);
      REG_TRACK_CTRL: begin
        read_data[TRACK_CTRL_ENABLE_BIT] = track_q.enable;
        read_data[TRACK_CTRL_ALPHA_LSB+:TRACK_COEF_W] = track_q.alpha;
        read_data[TRACK_CTRL_BETA_LSB+:TRACK_COEF_W] = track_q.beta;
      end
      REG_TRACK_GATE:     read_data = APB_DATA_W'(track_q.gate);
      REG_TRACK_MISSES:   read_data = APB_DATA_W'(track_q.misses);
      REG_TRACK_TIMEOUT:  read_data = track_q.timeout;
      REG_TRACK_DT_MIN:   read_data = APB_DATA_W'(track_q.dt_min);
      REG_TRACK_HORIZON:  read_data = APB_DATA_W'(track_q.horizon);
      REG_PKT_COUNT: begin
        read_only = 1'b1;
        read_data = pkt_count_q;
      end
      REG_REC_COUNT: begin
        read_only = 1'b1;
        read_data = rec_count_q;
      end
      REG_ERR_COUNT: begin
        read_only = 1'b1;
        read_data = err_count_q;
      end
      default:            addr_ok = 1'b0;
    endcase
  end

  // LOAD_BUSY and the start refusal count the loader's done or fail cycle as running, because the
  // bank leaves LOADING only at the edge after the loader's busy falls.
  assign load_running = load_busy || load_done || load_fail;

  // Gather the bank status
  always_comb begin
    bank_status        = '0;
    bank_status[2:0]   = bank_state_q[0];
    bank_status[6:4]   = bank_state_q[1];
    bank_status[8]     = active_valid_q;
    bank_status[9]     = active_bank_q;
    bank_status[10]    = commit_pending_q;
    bank_status[11]    = commit_bank_q;
    bank_status[12]    = load_running;
    bank_status[13]    = load_bank_q;
    bank_status[15:14] = load_cause_q;
  end

  // Check commands against the bank states
  assign ring_size = RING_W'(1) << ring_size_q;
  assign ring_full = occupancy_q >= ring_size;
  assign ring_idle = !ctrl_q[CTRL_ENABLE] && sched_cfg_stat.jobs == '0 && occupancy_q == '0;

  assign load_refused = load_running ||
      !(bank_state_q[req_data_q[0]] inside {BANK_FREE, BANK_READY}) ||
      (commit_pending_q && commit_bank_q == req_data_q[0]);
  assign commit_refused = commit_pending_q ||
      !(bank_state_q[req_data_q[0]] inside {BANK_LOADING, BANK_READY});

  always_comb begin
    refuse = !addr_ok;
    if (req_write_q) begin
      refuse = refuse || !full_word || read_only;
      unique case (req_addr_q)
        REG_RING_TAIL: refuse = refuse || (tail_delta_q > occupancy_q);
        REG_RING_SIZE: refuse = refuse || (req_data_q > 32'(RING_LOG2_MAX)) || !ring_idle;
        REG_RING_BASE_LO, REG_RING_BASE_HI: refuse = refuse || !ring_idle;
        REG_LOAD_CTRL: refuse = refuse || (req_data_q[1] && load_refused);
        REG_COMMIT: refuse = refuse || commit_refused;
        default: ;
      endcase
    end
  end

  assign wr_ctrl = act_write && !refuse && req_addr_q == REG_CTRL;
  assign wr_abort = act_write && !refuse && req_addr_q == REG_ABORT && req_data_q[0];
  assign wr_irq_status = act_write && !refuse && req_addr_q == REG_IRQ_STATUS;
  assign wr_load_ctrl = act_write && addr_ok && full_word && req_addr_q == REG_LOAD_CTRL;
  assign wr_commit = act_write && addr_ok && full_word && req_addr_q == REG_COMMIT;
  assign load_start = wr_load_ctrl && req_data_q[1] && !load_refused;
  assign commit_accept = wr_commit && !commit_refused;
  assign flip = hold_q && !sched_cfg_stat.pkt_open;
  assign epoch_next = epoch_q + 1'b1;

  // Respond to the transfer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
    end else if (act) begin
      prdata_q  <= (req_write_q || !addr_ok) ? '0 : read_data;
      pslverr_q <= refuse;
    end
  end

  assign pready  = pready_q;
  assign prdata  = prdata_q;
  assign pslverr = pslverr_q;

  // Write plain registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_q                <= '0;
      irq_enable_q          <= '0;
      load_addr_q           <= '0;
      load_sel_q            <= 1'b0;
      ring_base_q           <= '0;
      ring_size_q           <= '0;
      ring_tail_q           <= '0;
      watermark_q           <= '0;
      param_q               <= '0;
      param_q.forget_shift  <= FORGET_RESET;
      param_q.min_count     <= MIN_COUNT_RESET;
      param_q.age_limit     <= AGE_RESET;
      param_q.threshold     <= THRESHOLD_RESET;
      param_q.spread_gain   <= SPREAD_GAIN_RESET;
      param_q.power_min     <= POWER_MIN_RESET;
      param_q.offset_max    <= OFFSET_MAX_RESET;
      param_q.coherence_min <= COHERENCE_RESET;
      track_q               <= '0;
      track_q.alpha         <= TRACK_ALPHA_RESET;
      track_q.beta          <= TRACK_BETA_RESET;
      track_q.gate          <= TRACK_GATE_RESET;
      track_q.misses        <= TRACK_MISSES_RESET;
      track_q.timeout       <= TRACK_TIMEOUT_RESET;
      track_q.dt_min        <= TRACK_DT_MIN_RESET;
      track_q.horizon       <= TRACK_HORIZON_RESET;
      abort_q               <= 1'b0;
    end else begin
      abort_q <= wr_abort;
      if (wr_abort) begin
        ctrl_q[CTRL_ENABLE] <= 1'b0;
      end else if (wr_ctrl) begin
        ctrl_q <= req_data_q[CTRL_W-1:0];
      end
      if (act_write && !refuse) begin
        unique case (req_addr_q)
          REG_IRQ_ENABLE: irq_enable_q <= req_data_q[IRQ_W-1:0];
          REG_LOAD_ADDR_LO:
          load_addr_q[ADDR_LO_W-1:LOAD_ALIGN] <= req_data_q[ADDR_LO_W-1:LOAD_ALIGN];
          REG_LOAD_ADDR_HI: load_addr_q[AXI_ADDR_W-1:ADDR_LO_W] <= req_data_q[ADDR_HI_W-1:0];
          REG_LOAD_CTRL: load_sel_q <= req_data_q[0];
          REG_RING_BASE_LO:
          ring_base_q[ADDR_LO_W-1:RING_ALIGN] <= req_data_q[ADDR_LO_W-1:RING_ALIGN];
          REG_RING_BASE_HI: ring_base_q[AXI_ADDR_W-1:ADDR_LO_W] <= req_data_q[ADDR_HI_W-1:0];
          REG_RING_SIZE: ring_size_q <= req_data_q[4:0];
          REG_RING_TAIL: ring_tail_q <= req_data_q;
          REG_RING_WATERMARK: watermark_q <= req_data_q;
          REG_FORGET_SHIFT: param_q.forget_shift <= req_data_q[FORGET_W-1:0];
          REG_MIN_COUNT: param_q.min_count <= req_data_q[COUNT_W-1:0];
          REG_AGE_LIMIT: param_q.age_limit <= req_data_q[AGE_W-1:0];
          REG_THRESHOLD: param_q.threshold <= req_data_q[LOG2_W-1:0];
          REG_POWER_MIN: param_q.power_min <= req_data_q[POWER_W-1:0];
          REG_OFFSET_MAX: param_q.offset_max <= req_data_q[PHASE_W-1:0];
          REG_COHERENCE_MIN: param_q.coherence_min <= req_data_q[RATIO_W-1:0];
          REG_SPREAD_GAIN: param_q.spread_gain <= req_data_q[LOG2_W-1:0];
          REG_TRACK_CTRL: begin
            track_q.enable <= req_data_q[TRACK_CTRL_ENABLE_BIT];
            track_q.alpha  <= req_data_q[TRACK_CTRL_ALPHA_LSB+:TRACK_COEF_W];
            track_q.beta   <= req_data_q[TRACK_CTRL_BETA_LSB+:TRACK_COEF_W];
          end
          REG_TRACK_GATE: track_q.gate <= req_data_q[TRACK_GATE_W-1:0];
          REG_TRACK_MISSES: track_q.misses <= req_data_q[TRACK_MISSES_W-1:0];
          REG_TRACK_TIMEOUT: track_q.timeout <= req_data_q[TS_W-1:0];
          REG_TRACK_DT_MIN: track_q.dt_min <= req_data_q[TRACK_DT_MIN_W-1:0];
          REG_TRACK_HORIZON: track_q.horizon <= req_data_q[TRACK_HORIZON_W-1:0];
          default: ;
        endcase
      end
    end
  end

  // Move banks through their states
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_state_q     <= {N_BANKS{BANK_FREE}};
      active_valid_q   <= 1'b0;
      active_bank_q    <= 1'b0;
      active_dual_q    <= 1'b0;
      epoch_q          <= '0;
      commit_pending_q <= 1'b0;
      commit_bank_q    <= 1'b0;
      hold_q           <= 1'b0;
      load_bank_q      <= 1'b0;
      load_cause_q     <= '0;
      epoch_wrap_q     <= 1'b0;
    end else begin
      epoch_wrap_q <= flip && epoch_next == '0;

      for (int b = 0; b < N_BANKS; b++) begin
        if (flip && commit_bank_q == 1'(b)) begin
          bank_state_q[b] <= BANK_ACTIVE;
        end else if (flip && active_valid_q && active_bank_q == 1'(b)) begin
          bank_state_q[b] <= sched_cfg_stat.bank_busy[b] ? BANK_DRAINING : BANK_FREE;
        end else if (load_start && req_data_q[0] == 1'(b)) begin
          bank_state_q[b] <= BANK_LOADING;
        end else if (load_done && load_bank_q == 1'(b)) begin
          bank_state_q[b] <= BANK_READY;
        end else if (load_fail && load_bank_q == 1'(b)) begin
          bank_state_q[b] <= BANK_FREE;
        end else if (bank_state_q[b] == BANK_DRAINING && !sched_cfg_stat.bank_busy[b]) begin
          bank_state_q[b] <= BANK_FREE;
        end
      end

      if (flip) begin
        active_valid_q <= 1'b1;
        active_bank_q  <= commit_bank_q;
        active_dual_q  <= cfg_all_dual[commit_bank_q].dual;
        epoch_q        <= epoch_next;
      end

      // Hold commits until the bank is READY and the packet ends
      if (flip) begin
        commit_pending_q <= 1'b0;
      end else if (load_fail && load_bank_q == commit_bank_q && commit_pending_q) begin
        commit_pending_q <= 1'b0;
      end else if (commit_accept && !(load_fail && load_bank_q == req_data_q[0])) begin
        commit_pending_q <= 1'b1;
        commit_bank_q    <= req_data_q[0];
      end
      hold_q <= !flip && commit_pending_q && bank_state_q[commit_bank_q] == BANK_READY;

      if (load_start) begin
        load_bank_q  <= req_data_q[0];
        load_cause_q <= '0;
      end else if (load_fail) begin
        load_cause_q <= load_cause;
      end
      if (wr_load_ctrl && req_data_q[1] && load_refused) begin
        load_cause_q <= CAUSE_REFUSED;
      end
    end
  end

  // Gather interrupt events
  always_comb begin
    irq_set = '0;
    irq_set[IRQ_WATERMARK] = watermark_q != '0 && occupancy_q >= watermark_q;
    irq_set[IRQ_LOAD_DONE] = load_done;
    irq_set[IRQ_LOAD_ERR] = load_fail || (wr_load_ctrl && req_data_q[1] && load_refused);
    irq_set[IRQ_COMMIT_DONE] = flip;
    irq_set[IRQ_COMMIT_ERR]  = (wr_commit && commit_refused) ||
        (load_fail && commit_pending_q && load_bank_q == commit_bank_q) ||
        (commit_accept && load_fail && load_bank_q == req_data_q[0]);
    irq_set[IRQ_DRAINED] = sched_cfg_stat.drained && !drained_prev_q;
    irq_set[IRQ_WRITE_ERR] = wr_cfg_stat.write_err && !write_err_prev_q;
    irq_set[IRQ_DROP] = wr_cfg_drop;
  end

  // Keep sticky interrupt sources and the counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q     <= '0;
      irq_q            <= 1'b0;
      clear_err_q      <= 1'b0;
      drained_prev_q   <= 1'b0;
      write_err_prev_q <= 1'b0;
      occupancy_q      <= '0;
      pkt_count_q      <= '0;
      rec_count_q      <= '0;
      err_count_q      <= '0;
    end else begin
      drained_prev_q   <= sched_cfg_stat.drained;
      write_err_prev_q <= wr_cfg_stat.write_err;
      occupancy_q      <= wr_cfg_stat.head - ring_tail_q;
      clear_err_q      <= wr_irq_status && req_data_q[IRQ_WRITE_ERR];
      if (wr_irq_status) begin
        irq_status_q <= (irq_status_q & ~req_data_q[IRQ_W-1:0]) | irq_set;
      end else begin
        irq_status_q <= irq_status_q | irq_set;
      end
      irq_q <= |(irq_status_q & irq_enable_q);
      if (sched_cfg_stat.granted) begin
        pkt_count_q <= pkt_count_q + 1'b1;
      end
      if (sched_cfg_stat.retired) begin
        rec_count_q <= rec_count_q + 1'b1;
      end
      if (sched_cfg_stat.retired_err) begin
        err_count_q <= err_count_q + 1'b1;
      end
    end
  end

  assign irq = irq_q;
  assign cfg_ctx_epoch_wrap = epoch_wrap_q;
  assign cfg_ctx_epoch_zero = active_valid_q && epoch_q == '0;
  assign cfg_track_epoch_wrap = epoch_wrap_q;
  assign cfg_wr_clear_err = clear_err_q;

  // Drive the job table and the writer
  always_comb begin
    cfg_sched_ctrl                     = '0;
    cfg_sched_ctrl.enable              = ctrl_q[CTRL_ENABLE];
    cfg_sched_ctrl.drain               = ctrl_q[CTRL_DRAIN];
    cfg_sched_ctrl.abort_pulse         = abort_q;
    cfg_sched_ctrl.hold                = hold_q;
    cfg_sched_ctrl.bank_valid          = active_valid_q;
    cfg_sched_ctrl.bank                = active_bank_q;
    cfg_sched_ctrl.dual                = active_dual_q;
    cfg_sched_ctrl.epoch               = epoch_q;
    cfg_sched_ctrl.param               = param_q;
    cfg_sched_ctrl.param.force_acc     = ctrl_q[CTRL_FORCE_ACC];
    cfg_sched_ctrl.param.src_threshold = ctrl_q[CTRL_THRESH];
    cfg_sched_ctrl.track               = track_q;

    cfg_wr_ring                        = '0;
    cfg_wr_ring.base                   = {ring_base_q, RING_ALIGN'(0)};
    cfg_wr_ring.size_log2              = ring_size_q;
    cfg_wr_ring.tail                   = ring_tail_q;
    cfg_wr_ring.watermark              = watermark_q;
    cfg_wr_ring.drop_mode              = ctrl_q[CTRL_DROP];
  end

  // Load bank images
  sdw_cfg_load #(
      .IMAGE_BEATS     (IMAGE_BEATS),
      .IMAGE_DUAL_BEATS(IMAGE_DUAL_BEATS)
  ) u_load (
      .clk          (clk),
      .rst_n        (rst_n),
      .load_start   (load_start),
      .load_addr    ({load_addr_q, LOAD_ALIGN'(0)}),
      .load_busy    (load_busy),
      .load_done    (load_done),
      .load_fail    (load_fail),
      .load_cause   (load_cause),
      .beat_valid   (beat_valid),
      .beat_index   (beat_index),
      .beat_data    (beat_data),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast)
  );

  // Hold the tables of both banks
  sdw_cfg_tab u_tab (
      .clk                (clk),
      .rst_n              (rst_n),
      .beat_valid         (beat_valid),
      .beat_bank          (load_bank_q),
      .beat_index         (beat_index),
      .beat_data          (beat_data),
      .cfg_all_tab        (cfg_all_tab),
      .cfg_all_dual       (cfg_all_dual),
      .drift_cfg_cal_valid(drift_cfg_cal_valid),
      .drift_cfg_cal_req  (drift_cfg_cal_req),
      .cfg_drift_cal_coef (cfg_drift_cal_coef)
  );

  logic unused_inputs;
  assign unused_inputs = ^{sched_all_abort, pprot, req_strb_q};

endmodule
