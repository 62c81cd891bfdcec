// Bank image loader

module sdw_cfg_load
  import sdw_pkg::*;
#(
    parameter  int unsigned IMAGE_BEATS      = IMG_BEATS,
    parameter  int unsigned IMAGE_DUAL_BEATS = IMG_DUAL_BEATS,
    localparam int unsigned BEAT_IDX_W       = $clog2(IMG_DUAL_BEATS)
) (
    input logic clk,
    input logic rst_n,

    input  logic                  load_start,
    input  logic [AXI_ADDR_W-1:0] load_addr,
    output logic                  load_busy,
    output logic                  load_done,
    output logic                  load_fail,
    output logic [           1:0] load_cause,

    output logic                  beat_valid,
    output logic [BEAT_IDX_W-1:0] beat_index,
    output logic [AXI_DATA_W-1:0] beat_data,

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
    input  logic                  m_axi_rlast
);

  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;
  localparam int unsigned BYTE_SHIFT = $clog2(BEAT_BYTES);
  localparam int unsigned PAGE_BEATS = 4096 / BEAT_BYTES;
  localparam int unsigned PAGE_IDX_W = $clog2(PAGE_BEATS);
  localparam int unsigned BURST_MAX = 16;
  localparam int unsigned LOAD_COUNT_W = BEAT_IDX_W + 1;
  localparam int unsigned DUAL_EXTRA = IMAGE_DUAL_BEATS - IMAGE_BEATS;
  localparam logic [2:0] BEAT_SIZE = 3'(BYTE_SHIFT);
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_NORMAL = 4'b0010;
  localparam logic [1:0] RESP_OKAY = 2'b00;

  // Control word fields
  localparam int unsigned CW_SWEEP_LSB = 0;
  localparam int unsigned CW_EL_LSB = 8;

  localparam logic [1:0] CAUSE_BUS = 2'd2;
  localparam logic [1:0] CAUSE_FORMAT = 2'd3;

  typedef enum logic [1:0] {
    AR_IDLE  = 2'd0,
    AR_PREP  = 2'd1,
    AR_ISSUE = 2'd2
  } ar_state_e;

  ar_state_e                    ar_state_q;
  logic      [  AXI_ADDR_W-1:0] ar_addr_q;
  logic      [LOAD_COUNT_W-1:0] ar_left_q;
  logic      [LOAD_COUNT_W-1:0] ar_len_q;
  logic      [LOAD_COUNT_W-1:0] issued_q;
  logic      [LOAD_COUNT_W-1:0] received_q;
  logic                         busy_q;
  logic                         control_seen_q;
  logic                         failed_q;
  logic      [             1:0] cause_q;
  logic                         done_q;
  logic                         fail_q;
  logic                         beat_valid_q;
  logic      [  BEAT_IDX_W-1:0] beat_index_q;
  logic      [  AXI_DATA_W-1:0] beat_data_q;

  logic      [LOAD_COUNT_W-1:0] page_left;
  logic      [LOAD_COUNT_W-1:0] burst_len;
  logic                         take_beat;
  logic                         bad_control;
  logic      [     SWEEP_W-1:0] cw_sweeps;
  logic      [   EL_STEP_W-1:0] cw_el_steps;
  logic                         finish;
  logic                         extend;
  logic      [LOAD_COUNT_W-1:0] ar_left_next;

  // Size the next burst
  assign page_left = LOAD_COUNT_W'(PAGE_BEATS) - LOAD_COUNT_W'(ar_addr_q[BYTE_SHIFT+:PAGE_IDX_W]);
  always_comb begin
    burst_len = LOAD_COUNT_W'(BURST_MAX);
    if (ar_left_q < burst_len) begin
      burst_len = ar_left_q;
    end
    if (page_left < burst_len) begin
      burst_len = page_left;
    end
  end

  // Lengthen the load once the control word of a dual image is in
  assign extend = beat_valid_q && beat_index_q == '0 && beat_data_q[IMG_DUAL_BIT] && !failed_q;

  always_comb begin
    ar_left_next = ar_left_q;
    if (ar_state_q == AR_ISSUE && m_axi_arready) begin
      ar_left_next = ar_left_next - ar_len_q;
    end
    if (extend) begin
      ar_left_next = ar_left_next + LOAD_COUNT_W'(DUAL_EXTRA);
    end
  end

  // Issue read bursts
  // The issuer waits with nothing left until the control word is in, because a dual image is only
  // known to be longer from that word.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_state_q <= AR_IDLE;
      ar_addr_q  <= '0;
      ar_left_q  <= '0;
      ar_len_q   <= '0;
      issued_q   <= '0;
    end else begin
      ar_left_q <= ar_left_next;
      unique case (ar_state_q)
        AR_IDLE: begin
          if (load_start && !busy_q) begin
            ar_addr_q  <= {load_addr[AXI_ADDR_W-1:BYTE_SHIFT], BYTE_SHIFT'(0)};
            ar_left_q  <= LOAD_COUNT_W'(IMAGE_BEATS);
            issued_q   <= '0;
            ar_state_q <= AR_PREP;
          end
        end
        AR_PREP: begin
          if (failed_q || (ar_left_q == '0 && control_seen_q)) begin
            ar_state_q <= AR_IDLE;
          end else if (ar_left_q != '0) begin
            ar_len_q   <= burst_len;
            ar_state_q <= AR_ISSUE;
          end
        end
        AR_ISSUE: begin
          if (m_axi_arready) begin
            ar_addr_q  <= ar_addr_q + (AXI_ADDR_W'(ar_len_q) << BYTE_SHIFT);
            issued_q   <= issued_q + ar_len_q;
            ar_state_q <= AR_PREP;
          end
        end
        default: begin
          ar_state_q <= AR_IDLE;
        end
      endcase
    end
  end

  // Check the control word in beat 0
  assign cw_sweeps = m_axi_rdata[CW_SWEEP_LSB+:SWEEP_W];
  assign cw_el_steps = m_axi_rdata[CW_EL_LSB+:EL_STEP_W];
  assign bad_control = (cw_sweeps < SWEEP_W'(SWEEP_MIN)) || (cw_sweeps > SWEEP_W'(SWEEP_MAX)) ||
      (cw_el_steps == '0) || (cw_el_steps > EL_STEP_W'(30));

  assign take_beat = m_axi_rvalid && busy_q;
  assign finish = busy_q && ar_state_q == AR_IDLE && !load_start && received_q == issued_q &&
      !beat_valid_q;

  // Receive read beats and end the load
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q         <= 1'b0;
      control_seen_q <= 1'b0;
      failed_q       <= 1'b0;
      cause_q        <= '0;
      received_q     <= '0;
      done_q         <= 1'b0;
      fail_q         <= 1'b0;
      beat_valid_q   <= 1'b0;
    end else begin
      done_q       <= 1'b0;
      fail_q       <= 1'b0;
      beat_valid_q <= take_beat;
      if (beat_valid_q && beat_index_q == '0) begin
        control_seen_q <= 1'b1;
      end
      if (load_start && !busy_q) begin
        busy_q         <= 1'b1;
        control_seen_q <= 1'b0;
        failed_q       <= 1'b0;
        cause_q        <= '0;
        received_q     <= '0;
      end else if (finish) begin
        busy_q <= 1'b0;
        done_q <= !failed_q;
        fail_q <= failed_q;
      end
      if (take_beat) begin
        received_q <= received_q + 1'b1;
        if (m_axi_rresp != RESP_OKAY && !failed_q) begin
          failed_q <= 1'b1;
          cause_q  <= CAUSE_BUS;
        end else if (received_q == '0 && bad_control && !failed_q) begin
          failed_q <= 1'b1;
          cause_q  <= CAUSE_FORMAT;
        end
      end
    end
  end

  // Register each beat for the tables
  always_ff @(posedge clk) begin
    if (take_beat) begin
      beat_index_q <= received_q[BEAT_IDX_W-1:0];
      beat_data_q  <= m_axi_rdata;
    end
  end

  assign load_busy = busy_q;
  assign load_done = done_q;
  assign load_fail = fail_q;
  assign load_cause = cause_q;
  assign beat_valid = beat_valid_q;
  assign beat_index = beat_index_q;
  assign beat_data = beat_data_q;

  assign m_axi_arvalid = ar_state_q == AR_ISSUE;
  assign m_axi_arid = '0;
  assign m_axi_araddr = ar_addr_q;
  assign m_axi_arlen = AXI_LEN_W'(ar_len_q - 1'b1);
  assign m_axi_arsize = BEAT_SIZE;
  assign m_axi_arburst = BURST_INCR;
  assign m_axi_arcache = CACHE_NORMAL;
  assign m_axi_arprot = '0;
  assign m_axi_rready = busy_q;

  logic unused_read;
  assign unused_read = ^{m_axi_rid, m_axi_rlast, load_addr[BYTE_SHIFT-1:0]};

endmodule
