// Bank image loader against its mutant copy

module sdw_cfg_load_miter
  import sdw_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  load_start,
    input logic [AXI_ADDR_W-1:0] load_addr,
    input logic                  m_axi_arready,
    input logic                  m_axi_rvalid,
    input logic [  AXI_ID_W-1:0] m_axi_rid,
    input logic [AXI_DATA_W-1:0] m_axi_rdata,
    input logic [           1:0] m_axi_rresp,
    input logic                  m_axi_rlast
);

  localparam int unsigned BEAT_IDX_W = $clog2(IMG_DUAL_BEATS);

  // Outputs of one loader, compared as one word
  typedef struct packed {
    logic                  load_busy;
    logic                  load_done;
    logic                  load_fail;
    logic [1:0]            load_cause;
    logic                  beat_valid;
    logic [BEAT_IDX_W-1:0] beat_index;
    logic [AXI_DATA_W-1:0] beat_data;
    logic                  m_axi_arvalid;
    logic [AXI_ID_W-1:0]   m_axi_arid;
    logic [AXI_ADDR_W-1:0] m_axi_araddr;
    logic [AXI_LEN_W-1:0]  m_axi_arlen;
    logic [2:0]            m_axi_arsize;
    logic [1:0]            m_axi_arburst;
    logic [3:0]            m_axi_arcache;
    logic [2:0]            m_axi_arprot;
    logic                  m_axi_rready;
  } load_out_t;

  load_out_t design_out;
  load_out_t mutant_out;

  // Start from reset
  logic started_q = 1'b0;
  logic beat_seen_q = 1'b0;

  always @(posedge clk) started_q <= 1'b1;
  always @* if (!started_q) assume (!rst_n);

  // Note the first beat, which loads the beat registers that have no reset
  always @(posedge clk) if (design_out.beat_valid) beat_seen_q <= 1'b1;

  sdw_cfg_load u_design (
      .clk          (clk),
      .rst_n        (rst_n),
      .load_start   (load_start),
      .load_addr    (load_addr),
      .load_busy    (design_out.load_busy),
      .load_done    (design_out.load_done),
      .load_fail    (design_out.load_fail),
      .load_cause   (design_out.load_cause),
      .beat_valid   (design_out.beat_valid),
      .beat_index   (design_out.beat_index),
      .beat_data    (design_out.beat_data),
      .m_axi_arvalid(design_out.m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid   (design_out.m_axi_arid),
      .m_axi_araddr (design_out.m_axi_araddr),
      .m_axi_arlen  (design_out.m_axi_arlen),
      .m_axi_arsize (design_out.m_axi_arsize),
      .m_axi_arburst(design_out.m_axi_arburst),
      .m_axi_arcache(design_out.m_axi_arcache),
      .m_axi_arprot (design_out.m_axi_arprot),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (design_out.m_axi_rready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast)
  );

  sdw_cfg_load_mutant u_mutant (
      .clk          (clk),
      .rst_n        (rst_n),
      .load_start   (load_start),
      .load_addr    (load_addr),
      .load_busy    (mutant_out.load_busy),
      .load_done    (mutant_out.load_done),
      .load_fail    (mutant_out.load_fail),
      .load_cause   (mutant_out.load_cause),
      .beat_valid   (mutant_out.beat_valid),
      .beat_index   (mutant_out.beat_index),
      .beat_data    (mutant_out.beat_data),
      .m_axi_arvalid(mutant_out.m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid   (mutant_out.m_axi_arid),
      .m_axi_araddr (mutant_out.m_axi_araddr),
      .m_axi_arlen  (mutant_out.m_axi_arlen),
      .m_axi_arsize (mutant_out.m_axi_arsize),
      .m_axi_arburst(mutant_out.m_axi_arburst),
      .m_axi_arcache(mutant_out.m_axi_arcache),
      .m_axi_arprot (mutant_out.m_axi_arprot),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (mutant_out.m_axi_rready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast)
  );

  // Compare the beat registers, which hold their value in reset, once a beat has loaded them
  always @* begin
    if (started_q && (design_out.beat_valid || beat_seen_q)) begin
      assert (design_out.beat_index == mutant_out.beat_index);
      assert (design_out.beat_data == mutant_out.beat_data);
    end
  end

  // Compare every output after reset
  always @* begin
    if (started_q && rst_n) begin
      assert (design_out.load_busy == mutant_out.load_busy);
      assert (design_out.load_done == mutant_out.load_done);
      assert (design_out.load_fail == mutant_out.load_fail);
      assert (design_out.load_cause == mutant_out.load_cause);
      assert (design_out.beat_valid == mutant_out.beat_valid);
      assert (design_out.m_axi_arvalid == mutant_out.m_axi_arvalid);
      assert (design_out.m_axi_rready == mutant_out.m_axi_rready);
      if (design_out.m_axi_arvalid) begin
        assert (design_out.m_axi_arid == mutant_out.m_axi_arid);
        assert (design_out.m_axi_araddr == mutant_out.m_axi_araddr);
        assert (design_out.m_axi_arlen == mutant_out.m_axi_arlen);
        assert (design_out.m_axi_arsize == mutant_out.m_axi_arsize);
        assert (design_out.m_axi_arburst == mutant_out.m_axi_arburst);
        assert (design_out.m_axi_arcache == mutant_out.m_axi_arcache);
        assert (design_out.m_axi_arprot == mutant_out.m_axi_arprot);
      end
    end
  end

  // Relate the internal state of the two copies
  // These invariants strengthen the induction. The copies differ only in control_seen_q and the
  // read issuer state, from the cycle after the control beat until one cycle after the next beat
  // is in, or until a failed load starts again. A running load then still has its whole image to
  // receive, so the design cannot finish early.
  localparam int unsigned SUM_W = $clog2(IMG_DUAL_BEATS) + 1;

  logic               window;
  logic [SUM_W-1:0]   load_sum;
  logic [BEAT_IDX_W-1:0] next_index;

  assign window = u_design.control_seen_q != u_mutant.control_seen_q;
  assign load_sum = SUM_W'(u_design.issued_q) + SUM_W'(u_design.ar_left_q);
  assign next_index = u_design.received_q[BEAT_IDX_W-1:0];

  always @* begin
    if (started_q && rst_n) begin
      assert (u_design.busy_q == u_mutant.busy_q);
      assert (u_design.failed_q == u_mutant.failed_q);
      assert (u_design.cause_q == u_mutant.cause_q);
      assert (u_design.received_q == u_mutant.received_q);
      assert (u_design.issued_q == u_mutant.issued_q);
      assert (u_design.ar_addr_q == u_mutant.ar_addr_q);
      assert (u_design.ar_left_q == u_mutant.ar_left_q);
      assert (u_design.ar_len_q == u_mutant.ar_len_q);
      assert (u_design.done_q == u_mutant.done_q);
      assert (u_design.fail_q == u_mutant.fail_q);
      assert (u_design.beat_valid_q == u_mutant.beat_valid_q);
      if (u_design.ar_state_q != u_mutant.ar_state_q) begin
        assert (u_design.busy_q && u_design.control_seen_q && u_design.received_q <= 3);
        assert (u_design.ar_state_q == 2'd0 && u_mutant.ar_state_q == 2'd1 && u_design.ar_left_q == '0);
        assert (load_sum == SUM_W'(IMG_BEATS) || load_sum == SUM_W'(IMG_DUAL_BEATS));
      end
      if (!u_design.busy_q) begin
        assert (u_design.ar_state_q == 2'd0);
      end
      if (window) begin
        assert (u_design.control_seen_q);
      end
      if (window && u_design.busy_q) begin
        assert ((u_design.received_q == 1 && !u_design.beat_valid_q) ||
                (u_design.received_q == 2 && u_design.beat_valid_q));
      end
      if (u_design.busy_q && u_design.beat_valid_q) begin
        assert (u_design.beat_index_q + 1'b1 == next_index);
      end
      if (u_design.busy_q && !u_design.control_seen_q) begin
        assert ((u_design.received_q == 0 && !u_design.beat_valid_q) ||
                (u_design.received_q == 1 && u_design.beat_valid_q));
      end
      if (u_design.busy_q && !u_mutant.control_seen_q) begin
        assert (u_design.received_q <= 1 || (u_design.received_q == 2 && u_design.beat_valid_q));
        assert (load_sum == SUM_W'(IMG_BEATS) ||
                (load_sum == SUM_W'(IMG_DUAL_BEATS) &&
                 (u_design.received_q == 2 || (u_design.received_q == 1 && !u_design.beat_valid_q))));
      end
    end
  end

endmodule
