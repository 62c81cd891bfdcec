// Top-level testbench

`timescale 1ns / 1ps

module tb_top;
  import sdw_pkg::*;

  localparam realtime CLK_HALF = 1.25ns;
  localparam int unsigned MAX_PACKETS = 4096;
  localparam int unsigned MAX_BEATS = 1 << 20;
  // Print each record that comes within 1,000 cycles of the 14,000-cycle latency limit
  localparam longint unsigned LATENCY_NOTE = 13000;

  // Clock and reset
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #(CLK_HALF) clk = ~clk;

  // IQ stream
  logic                  s_axis_tvalid;
  logic                  s_axis_tready;
  logic [   TDATA_W-1:0] s_axis_tdata;
  logic [   TUSER_W-1:0] s_axis_tuser;
  logic                  s_axis_tlast;

  // APB
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [           3:0] pstrb;
  logic [           2:0] pprot;
  logic                  pready;
  logic [APB_DATA_W-1:0] prdata;
  logic                  pslverr;

  // AXI4 manager
  logic [  AXI_ID_W-1:0] m_axi_awid;
  logic [AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [ AXI_LEN_W-1:0] m_axi_awlen;
  logic [           2:0] m_axi_awsize;
  logic [           1:0] m_axi_awburst;
  logic [           3:0] m_axi_awcache;
  logic [           2:0] m_axi_awprot;
  logic                  m_axi_awvalid;
  logic                  m_axi_awready;
  logic [AXI_DATA_W-1:0] m_axi_wdata;
  logic [           7:0] m_axi_wstrb;
  logic                  m_axi_wlast;
  logic                  m_axi_wvalid;
  logic                  m_axi_wready;
  logic [  AXI_ID_W-1:0] m_axi_bid;
  logic [           1:0] m_axi_bresp;
  logic                  m_axi_bvalid;
  logic                  m_axi_bready;
  logic [  AXI_ID_W-1:0] m_axi_arid;
  logic [AXI_ADDR_W-1:0] m_axi_araddr;
  logic [ AXI_LEN_W-1:0] m_axi_arlen;
  logic [           2:0] m_axi_arsize;
  logic [           1:0] m_axi_arburst;
  logic [           3:0] m_axi_arcache;
  logic [           2:0] m_axi_arprot;
  logic                  m_axi_arvalid;
  logic                  m_axi_arready;
  logic [  AXI_ID_W-1:0] m_axi_rid;
  logic [AXI_DATA_W-1:0] m_axi_rdata;
  logic [           1:0] m_axi_rresp;
  logic                  m_axi_rlast;
  logic                  m_axi_rvalid;
  logic                  m_axi_rready;
  logic                  irq;

  sdw_top u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tlast (s_axis_tlast),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .pready       (pready),
      .prdata       (prdata),
      .pslverr      (pslverr),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .irq          (irq)
  );

  // Memory
  logic [31:0] mem_seed;
  logic [ 7:0] mem_ready_percent;

  sdw_tb_axi_mem u_mem (
      .clk          (clk),
      .rst_n        (rst_n),
      .seed         (mem_seed),
      .ready_percent(mem_ready_percent),
      .awid         (m_axi_awid),
      .awaddr       (m_axi_awaddr),
      .awlen        (m_axi_awlen),
      .awsize       (m_axi_awsize),
      .awburst      (m_axi_awburst),
      .awvalid      (m_axi_awvalid),
      .awready      (m_axi_awready),
      .wdata        (m_axi_wdata),
      .wstrb        (m_axi_wstrb),
      .wlast        (m_axi_wlast),
      .wvalid       (m_axi_wvalid),
      .wready       (m_axi_wready),
      .bid          (m_axi_bid),
      .bresp        (m_axi_bresp),
      .bvalid       (m_axi_bvalid),
      .bready       (m_axi_bready),
      .arid         (m_axi_arid),
      .araddr       (m_axi_araddr),
      .arlen        (m_axi_arlen),
      .arsize       (m_axi_arsize),
      .arburst      (m_axi_arburst),
      .arvalid      (m_axi_arvalid),
      .arready      (m_axi_arready),
      .rid          (m_axi_rid),
      .rdata        (m_axi_rdata),
      .rresp        (m_axi_rresp),
      .rlast        (m_axi_rlast),
      .rvalid       (m_axi_rvalid),
      .rready       (m_axi_rready)
  );

  // Context write-back monitor
  localparam int unsigned CTX_RAM_W = 256;

  logic [                     CTX_GROUPS-1:0] ctx_ram_write;
  logic [    CTX_GROUPS-1:0][CTX_INDEX_W-1:0] ctx_ram_addr;
  logic [CTX_GROUPS-1:0][CTX_RAM_W-1:0] ctx_ram_wdata;

`ifdef SDW_CTX_NETLIST
  // Tap the wrapper instances of the netlist by name, because synthesis keeps
  // each generate scope and instance as one escaped name
  if (CTX_GROUPS != 14) begin : g_ctx_tap_count
    $error("tb_top: the gate-level tap lists 14 matrix RAMs");
  end

  assign ctx_ram_write[0] = u_dut.u_ctx.u_merge.\g_matrix_ram[0].u_matrix_ram .ce && u_dut.u_ctx.u_merge.\g_matrix_ram[0].u_matrix_ram .we;
  assign ctx_ram_addr[0] = u_dut.u_ctx.u_merge.\g_matrix_ram[0].u_matrix_ram .addr;
  assign ctx_ram_wdata[0] = u_dut.u_ctx.u_merge.\g_matrix_ram[0].u_matrix_ram .wdata;
  assign ctx_ram_write[1] = u_dut.u_ctx.u_merge.\g_matrix_ram[1].u_matrix_ram .ce && u_dut.u_ctx.u_merge.\g_matrix_ram[1].u_matrix_ram .we;
  assign ctx_ram_addr[1] = u_dut.u_ctx.u_merge.\g_matrix_ram[1].u_matrix_ram .addr;
  assign ctx_ram_wdata[1] = u_dut.u_ctx.u_merge.\g_matrix_ram[1].u_matrix_ram .wdata;
  assign ctx_ram_write[2] = u_dut.u_ctx.u_merge.\g_matrix_ram[2].u_matrix_ram .ce && u_dut.u_ctx.u_merge.\g_matrix_ram[2].u_matrix_ram .we;
  assign ctx_ram_addr[2] = u_dut.u_ctx.u_merge.\g_matrix_ram[2].u_matrix_ram .addr;
  assign ctx_ram_wdata[2] = u_dut.u_ctx.u_merge.\g_matrix_ram[2].u_matrix_ram .wdata;
  assign ctx_ram_write[3] = u_dut.u_ctx.u_merge.\g_matrix_ram[3].u_matrix_ram .ce && u_dut.u_ctx.u_merge.\g_matrix_ram[3].u_matrix_ram .we;
  assign ctx_ram_addr[3] = u_dut.u_ctx.u_merge.\g_matrix_ram[3].u_matrix_ram .addr;
  assign ctx_ram_wdata[3] = u_dut.u_ctx.u_merge.\g_matrix_ram[3].u_matrix_ram .wdata;
  assign ctx_ram_write[4] = u_dut.u_ctx.u_merge.\g_matrix_ram[4].u_matrix_ram .ce && u_dut.u_ctx.u_merge.\g_matrix_ram[4].u_matrix_ram .we;
  assign ctx_ram_addr[4] = u_dut.u_ctx.u_merge.\g_matrix_ram[4].u_matrix_ram .addr;
  assign ctx_ram_wdata[4] = u_dut.u_ctx.u_merge.\g_matrix_ram[4].u_matrix_ram .wdata;
  assign ctx_ram_write[5] = u_dut.u_ctx.u_merge.\g_matrix_ram[5].u_matrix_ram .ce && u_dut.u_ctx.u_merge.\g_matrix_ram[5].u_matrix_ram .we;
  assign ctx_ram_addr[5] = u_dut.u_ctx.u_merge.\g_matrix_ram[5].u_matrix_ram .addr;
  assign ctx_ram_wdata[5] = u_dut.u_ctx.u_merge.\g_matrix_ram[5].u_matrix_ram .wdata;
  assign ctx_ram_write[6] = u_dut.u_ctx.u_merge.\g_matrix_ram[6].u_matrix_ram .ce && u_dut.u_ctx.u_merge.\g_matrix_ram[6].u_matrix_ram .we;
  assign ctx_ram_addr[6] = u_dut.u_ctx.u_merge.\g_matrix_ram[6].u_matrix_ram .addr;
  assign ctx_ram_wdata[6] = u_dut.u_ctx.u_merge.\g_matrix_ram[6].u_matrix_ram .wdata;
  assign ctx_ram_write[7] = u_dut.u_ctx.u_merge.\g_matrix_ram[7].u_matrix_ram .ce && u_dut.u_ctx.u_merge.\g_matrix_ram[7].u_matrix_ram .we;
  assign ctx_ram_addr[7] = u_dut.u_ctx.u_merge.\g_matrix_ram[7].u_matrix_ram .addr;
  assign ctx_ram_wdata[7] = u_dut.u_ctx.u_merge.\g_matrix_ram[7].u_matrix_ram .wdata;
  assign ctx_ram_write[8] = u_dut.u_ctx.u_merge.\g_matrix_ram[8].u_matrix_ram .ce && u_dut.u_ctx.u_merge.\g_matrix_ram[8].u_matrix_ram .we;
  assign ctx_ram_addr[8] = u_dut.u_ctx.u_merge.\g_matrix_ram[8].u_matrix_ram .addr;
  assign ctx_ram_wdata[8] = u_dut.u_ctx.u_merge.\g_matrix_ram[8].u_matrix_ram .wdata;
  assign ctx_ram_write[9] = u_dut.u_ctx.u_merge.\g_matrix_ram[9].u_matrix_ram .ce && u_dut.u_ctx.u_merge.\g_matrix_ram[9].u_matrix_ram .we;
  assign ctx_ram_addr[9] = u_dut.u_ctx.u_merge.\g_matrix_ram[9].u_matrix_ram .addr;
  assign ctx_ram_wdata[9] = u_dut.u_ctx.u_merge.\g_matrix_ram[9].u_matrix_ram .wdata;
  assign ctx_ram_write[10] = u_dut.u_ctx.u_merge.\g_matrix_ram[10].u_matrix_ram .ce && u_dut.u_ctx.u_merge.\g_matrix_ram[10].u_matrix_ram .we;
  assign ctx_ram_addr[10] = u_dut.u_ctx.u_merge.\g_matrix_ram[10].u_matrix_ram .addr;
  assign ctx_ram_wdata[10] = u_dut.u_ctx.u_merge.\g_matrix_ram[10].u_matrix_ram .wdata;
  assign ctx_ram_write[11] = u_dut.u_ctx.u_merge.\g_matrix_ram[11].u_matrix_ram .ce && u_dut.u_ctx.u_merge.\g_matrix_ram[11].u_matrix_ram .we;
  assign ctx_ram_addr[11] = u_dut.u_ctx.u_merge.\g_matrix_ram[11].u_matrix_ram .addr;
  assign ctx_ram_wdata[11] = u_dut.u_ctx.u_merge.\g_matrix_ram[11].u_matrix_ram .wdata;
  assign ctx_ram_write[12] = u_dut.u_ctx.u_merge.\g_matrix_ram[12].u_matrix_ram .ce && u_dut.u_ctx.u_merge.\g_matrix_ram[12].u_matrix_ram .we;
  assign ctx_ram_addr[12] = u_dut.u_ctx.u_merge.\g_matrix_ram[12].u_matrix_ram .addr;
  assign ctx_ram_wdata[12] = u_dut.u_ctx.u_merge.\g_matrix_ram[12].u_matrix_ram .wdata;
  assign ctx_ram_write[13] = u_dut.u_ctx.u_merge.\g_matrix_ram[13].u_matrix_ram .ce && u_dut.u_ctx.u_merge.\g_matrix_ram[13].u_matrix_ram .we;
  assign ctx_ram_addr[13] = u_dut.u_ctx.u_merge.\g_matrix_ram[13].u_matrix_ram .addr;
  assign ctx_ram_wdata[13] = u_dut.u_ctx.u_merge.\g_matrix_ram[13].u_matrix_ram .wdata;
`else
  for (genvar group = 0; group < CTX_GROUPS; group++) begin : g_ctx_tap
    assign ctx_ram_write[group] = u_dut.u_ctx.u_merge.g_matrix_ram[group].u_matrix_ram.ce &&
        u_dut.u_ctx.u_merge.g_matrix_ram[group].u_matrix_ram.we;
    assign ctx_ram_addr[group] = u_dut.u_ctx.u_merge.g_matrix_ram[group].u_matrix_ram.addr;
    assign ctx_ram_wdata[group] = u_dut.u_ctx.u_merge.g_matrix_ram[group].u_matrix_ram.wdata;
  end
`endif

  sdw_tb_ctx_monitor #(
      .RAM_W(CTX_RAM_W)
  ) u_ctx_monitor (
      .clk      (clk),
      .ram_write(ctx_ram_write),
      .ram_addr (ctx_ram_addr),
      .ram_wdata(ctx_ram_wdata)
  );

  // Test state
  string           vec_dir;
  int unsigned     seed;
  longint unsigned watchdog_cycles;
  longint unsigned cycle = 0;
  int unsigned     iq_rng;
  int unsigned     probe_rng;
  int unsigned     errors;

  // Stimulus and expectations
  logic [TDATA_W-1:0] iq_data[$];
  logic [TUSER_W-1:0] iq_user[$];
  logic               iq_last[$];
  int unsigned        iq_gap[$];
  logic [AXI_DATA_W-1:0] exp_record[$];
  int unsigned        packets_total;
  int unsigned        packets_released;
  int unsigned        packets_sent;
  longint unsigned    tlast_cycle[MAX_PACKETS];
  int unsigned        records_seen;
  int unsigned        records_expected;
  longint unsigned    max_latency_limit;
  longint unsigned    latency_max;
  longint unsigned    latency_sum;
  logic [AXI_ADDR_W-1:0] ring_base;
  int unsigned        ring_log2;
  logic               allow_drops;
  int unsigned        drops_seen;
  int                 drops_expected;
  int unsigned        stream_ready_percent;
  logic               consumer_on;
  int unsigned        consumer_period;
  logic               tb_ready = 1'b0;
  int unsigned        ctx_writes_expected;
  longint unsigned    max_solve_interval;
  int unsigned        solves_seen;
  longint unsigned    first_solve_cycle;
  longint unsigned    last_solve_cycle;
  longint unsigned    solve_gap_max;
  longint unsigned    ingest_stall_cycles;
  logic               contiguous_sequence;
  semaphore           apb_lock = new(1);
  logic [3:0]         write_strobe = 4'hF;

  // Replay checking of reconfiguration, abort and reset cases
  logic               replay_mode = 1'b0;
  logic               log_flips = 1'b0;
  logic               source_flush = 1'b0;
  int unsigned        packets_granted = 0;
  int unsigned        ring_slot_reset = 0;
  int                 event_fd = 0;

  // Register probe and counter checks
  int unsigned        reset_count = 0;
  logic               reset_watch_on = 1'b0;
  int unsigned        lost_to_reset = 0;
  longint unsigned    last_reset_cycle = 0;
  int unsigned        probe_period = 0;
  longint unsigned    probe_reads = 0;
  logic               check_counters = 1'b0;
  int unsigned        error_records = 0;
  int unsigned        dual_records = 0;
  int unsigned        ref_outside_records = 0;
  int unsigned        error_records_reset = 0;

  // Drops found from sequence gaps, write errors and the interrupt handler
  int unsigned        drops_total = 0;
  int unsigned        drops_at_reset = 0;
  logic [15:0]        seq_next = '0;
  logic               allow_write_errors = 1'b0;
  logic               irq_handler_on = 1'b0;
  logic               irq_busy = 1'b0;
  logic [7:0]         irq_enable_shadow = '0;
  logic               watermark_masked = 1'b0;
  logic [31:0]        watermark_shadow = '0;
  logic [31:0]        tail_shadow = '0;
  logic               consumer_partial = 1'b0;
  int unsigned        consumer_rng;
  longint unsigned    irq_seen[8] = '{default: 0};

  // Give the IQ source and the register probe states of their own, because
  // they draw in the same cycles in an order of the simulator's choosing
  function automatic int unsigned iq_random();
    iq_rng = iq_rng * 32'd1103515245 + 32'd12345;
    return iq_rng >> 8;
  endfunction

  function automatic int unsigned probe_random();
    probe_rng = probe_rng * 32'd1103515245 + 32'd12345;
    return probe_rng >> 8;
  endfunction

  function automatic int unsigned consumer_random();
    consumer_rng = consumer_rng * 32'd1103515245 + 32'd12345;
    return consumer_rng >> 8;
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // Watchdog counts cycles, so a hang fails the test by itself
  always @(posedge clk) begin
    if (cycle > watchdog_cycles) begin
      $display("TEST FAILED top %s: cycle watchdog after %0d cycles, %0d of %0d records",
               vec_dir, cycle, records_seen, records_expected);
      if (event_fd != 0) $fflush(event_fd);
      $fatal(1);
    end
  end

  // Report progress
  always @(posedge clk) begin
    if (cycle % 50000 == 0 && cycle != 0) begin
      $display("top: cycle %0d, %0d of %0d packets sent, %0d records, tvalid %0b tready %0b irq %0b",
               cycle, packets_sent, packets_total, records_seen, s_axis_tvalid, s_axis_tready, irq);
    end
  end

  // Count ingest stalls
  always @(negedge clk) begin
    if (s_axis_tvalid && !s_axis_tready) ingest_stall_cycles++;
  end

  // Read stimulus files
  task automatic read_files();
    int fd;
    int unsigned gap;
    logic [TDATA_W-1:0] data;
    logic [TUSER_W-1:0] user;
    logic last;
    logic [AXI_DATA_W-1:0] word;
    string key;
    longint unsigned value;

    fd = $fopen({vec_dir, "/iq.hex"}, "r");
    if (fd == 0) $fatal(1, "TEST FAILED top: missing iq.hex");
    while ($fscanf(fd, "%h %h %h %d", data, user, last, gap) == 4) begin
      iq_data.push_back(data);
      iq_user.push_back(user);
      iq_last.push_back(last);
      iq_gap.push_back(gap);
      if (last) packets_total++;
    end
    $fclose(fd);

    fd = $fopen({vec_dir, "/records.hex"}, "r");
    if (fd == 0) $fatal(1, "TEST FAILED top: missing records.hex");
    while ($fscanf(fd, "%h", word) == 1) exp_record.push_back(word);
    $fclose(fd);
    records_expected = exp_record.size() / RECORD_BEATS;

    fd = $fopen({vec_dir, "/expect.txt"}, "r");
    if (fd != 0) begin
      while ($fscanf(fd, "%s %d", key, value) == 2) begin
        case (key)
          "max_latency": max_latency_limit = value;
          "ring_log2": ring_log2 = int'(value);
          "ring_base": ring_base = AXI_ADDR_W'(value);
          "allow_drops": allow_drops = (value != 0);
          "dropped_records": drops_expected = int'(value);
          "watchdog": watchdog_cycles = value;
          "stream_ready_percent": stream_ready_percent = int'(value);
          "mem_ready_percent": mem_ready_percent = 8'(value);
          "replay": replay_mode = (value != 0);
          "log_flips": log_flips = (value != 0);
          "ctx_writes": ctx_writes_expected = int'(value);
          "max_solve_interval": max_solve_interval = value;
          "contiguous_sequence": contiguous_sequence = (value != 0);
          "check_counters": check_counters = (value != 0);
          "write_errors": allow_write_errors = (value != 0);
          "irq_handler": irq_handler_on = (value != 0);
          "reset_watch": reset_watch_on = (value != 0);
          default: $fatal(1, "TEST FAILED top: unknown expect key %s", key);
        endcase
      end
      $fclose(fd);
    end
    u_mem.load({vec_dir, "/mem.hex"});
    if (replay_mode) begin
      records_expected = packets_total;
      event_fd = $fopen({vec_dir, "/events.txt"}, "w");
    end
    if (ctx_writes_expected != 0) u_ctx_monitor.load({vec_dir, "/ctx_writes.hex"}, ctx_writes_expected);
    else if (replay_mode) u_ctx_monitor.log_to({vec_dir, "/ctx_writes_out.hex"});
    $display("top: %0d beats in %0d packets, %0d records expected", iq_data.size(),
             packets_total, records_expected);
  endtask

  // APB transfers
  task automatic apb_access(input logic write, input logic [APB_ADDR_W-1:0] addr,
                            input logic [APB_DATA_W-1:0] wdata, output logic [APB_DATA_W-1:0] rdata,
                            output logic error);
    @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= wdata;
    pstrb   <= write ? write_strobe : 4'h0;
    pprot   <= 3'b000;
    @(posedge clk);
    penable <= 1'b1;
    // Sample completion at the falling edge, away from the rising-edge updates
    forever begin
      @(negedge clk);
      if (pready) break;
    end
    rdata = prdata;
    error = pslverr;
    @(posedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;

    // Follow the registers that the interrupt handler and the consumer need
    if (write && !error) begin
      if (addr == REG_IRQ_ENABLE) irq_enable_shadow = wdata[7:0];
      if (addr == REG_RING_WATERMARK) watermark_shadow = wdata;
      if (addr == REG_CTRL && event_fd != 0) $fdisplay(event_fd, "ctrl %0d %0d", wdata, cycle - 1);
    end
  endtask


  task automatic apb_write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data,
                           input logic expect_error);
    logic [APB_DATA_W-1:0] unused;
    logic error;
    apb_lock.get();
    apb_access(1'b1, addr, data, unused, error);
    apb_lock.put();
    if (error != expect_error) begin
      $display("TEST FAILED top %s: APB write %h <= %h pslverr %0d, expected %0d", vec_dir, addr,
               data, error, expect_error);
      $fatal(1);
    end
  endtask

  task automatic apb_read(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data);
    logic error;
    apb_lock.get();
    apb_access(1'b0, addr, '0, data, error);
    apb_lock.put();
    if (error) begin
      $display("TEST FAILED top %s: APB read %h gave pslverr", vec_dir, addr);
      $fatal(1);
    end
  endtask

  // IQ source: sends released packets with their gaps and random valid holes
  logic               src_tvalid;
  logic [TDATA_W-1:0] src_tdata;
  logic [TUSER_W-1:0] src_tuser;
  logic               src_tlast;
  logic               late_tvalid = 1'b0;
  logic [TDATA_W-1:0] late_tdata = '0;
  logic [TUSER_W-1:0] late_tuser = '0;
  logic               late_tlast = 1'b0;
  logic               mid_cycle_drive = 1'b0;
  logic               hold_first_beat = 1'b0;
  logic               source_parked = 1'b0;
  logic [1:0]         accepted_first = '0;
  int unsigned        accepted_packet[2];

  // Copy the source to the port a quarter cycle after the edge when asked, so
  // that a path from tvalid to tready changes tready between edges
  always @(posedge clk) begin
    #(CLK_HALF / 2);
    late_tvalid = src_tvalid;
    late_tdata  = src_tdata;
    late_tuser  = src_tuser;
    late_tlast  = src_tlast;
  end

  assign s_axis_tvalid = mid_cycle_drive ? late_tvalid : src_tvalid;
  assign s_axis_tdata  = mid_cycle_drive ? late_tdata : src_tdata;
  assign s_axis_tuser  = mid_cycle_drive ? late_tuser : src_tuser;
  assign s_axis_tlast  = mid_cycle_drive ? late_tlast : src_tlast;

  initial begin
    int unsigned index;
    src_tvalid = 1'b0;
    src_tdata  = '0;
    src_tuser  = '0;
    src_tlast  = 1'b0;
    index = 0;
    wait (tb_ready);
    @(posedge clk);
    forever begin
      // Drop valid only when the next beat cannot follow at once, so that one
      // time step never carries two assignments to it
      if (index >= iq_data.size() || packets_sent >= packets_released) begin
        src_tvalid <= 1'b0;
        while (index >= iq_data.size() || packets_sent >= packets_released) @(posedge clk);
      end
      if (iq_gap[index] != 0 || (iq_random() % 100) >= stream_ready_percent) begin
        src_tvalid <= 1'b0;
        repeat (iq_gap[index]) @(posedge clk);
        while ((iq_random() % 100) >= stream_ready_percent) @(posedge clk);
      end

      // Skip the rest of a packet that a reset cut
      if (source_flush) begin
        source_flush = 1'b0;
        accepted_first = '0;
        if (index != 0 && !iq_last[index-1]) begin
          while (!iq_last[index]) index++;
          tlast_cycle[packets_sent] = cycle;
          packets_sent++;
          index++;
          if (event_fd != 0) $fdisplay(event_fd, "cut %0d %0d", packets_sent - 1, cycle);
          continue;
        end
      end

      // Park at a first beat while a placed access is set up
      if (hold_first_beat && (index == 0 || iq_last[index-1])) begin
        src_tvalid <= 1'b0;
        source_parked = 1'b1;
        do @(posedge clk); while (hold_first_beat);
        source_parked = 1'b0;
      end

      src_tvalid <= 1'b1;
      src_tdata  <= iq_data[index];
      src_tuser  <= iq_user[index];
      src_tlast  <= iq_last[index];
      // Sample the handshake at the falling edge, then take the rising edge
      forever begin
        @(negedge clk);
        if (s_axis_tready || source_flush) break;
      end
      if (!s_axis_tready) continue;
      @(posedge clk);
      if (index == 0 || iq_last[index-1]) begin
        packets_granted++;
        if (event_fd != 0) $fdisplay(event_fd, "grant %0d %0d", packets_sent, cycle);
      end
      // Log the second beat taken after a first beat, which is beat 2 of the
      // packet or, for a packet shorter than three beats, a beat of the next
      if (accepted_first[1] && event_fd != 0)
        $fdisplay(event_fd, "beat2 %0d %0d", accepted_packet[1], cycle);
      accepted_first[1]  = accepted_first[0];
      accepted_packet[1] = accepted_packet[0];
      accepted_first[0]  = index == 0 || iq_last[index-1];
      accepted_packet[0] = packets_sent;
      if (iq_last[index]) begin
        tlast_cycle[packets_sent] = cycle;
        if (event_fd != 0) $fdisplay(event_fd, "tlast %0d %0d", packets_sent, cycle);
        packets_sent++;
      end
      index++;
    end
  end

  // Record checker: compares every written record with the model's
  initial begin
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_ADDR_W-1:0] want_addr;
    logic [AXI_DATA_W-1:0] beat;
    longint unsigned       done;
    int unsigned           expected_index;
    int unsigned           written;
    int                    dump_fd;
    longint unsigned       latency;
    logic [7:0]            record_status;
    expected_index = 0;
    written = 0;
    wait (tb_ready);
    dump_fd = $fopen({vec_dir, "/records_out.hex"}, "w");
    forever begin
      @(posedge clk);
      while (u_mem.error_time.size() != 0) begin
        done = u_mem.error_time.pop_front();
        if (!allow_write_errors) begin
          $display("TEST FAILED top %s: write error response at cycle %0d in a case without them", vec_dir,
                   done);
          $fatal(1);
        end
        if (event_fd != 0) $fdisplay(event_fd, "werr %0d", done);
      end
      while (u_mem.done_addr.size() != 0) begin
        addr = u_mem.done_addr.pop_front();
        done = u_mem.done_time.pop_front();
        if (expected_index >= records_expected) begin
          $display("TEST FAILED top %s: record written beyond the %0d expected", vec_dir,
                   records_expected);
          $fatal(1);
        end
        want_addr = ring_base + AXI_ADDR_W'(64 * ((written - ring_slot_reset) % (1 << ring_log2)));
        if (addr != want_addr) begin
          $display("TEST FAILED top %s: record %0d at %h, expected %h", vec_dir, written, addr,
                   want_addr);
          $fatal(1);
        end
        for (int b = 0; b < RECORD_BEATS; b++) begin
          beat = u_mem.done_data.pop_front();
          if (b == 0) begin
            record_status = beat[23:16];
            if (beat[REC_DUAL_BIT]) dual_records++;
            if (beat[REC_REF_OUTSIDE_BIT]) ref_outside_records++;
          end
          $fdisplay(dump_fd, "%016h", beat);
          $fflush(dump_fd);
          // Count the records dropped before this one from its sequence number
          if (b == 0 && replay_mode) begin
            if (allow_drops && beat[15:0] != seq_next) begin
              drops_total += int'(16'(beat[15:0] - seq_next));
              records_expected -= int'(16'(beat[15:0] - seq_next));
            end
            seq_next = beat[15:0] + 16'd1;
          end

          // Skip records the engine dropped in drop mode
          if (b == 0 && allow_drops && !replay_mode) begin
            while (expected_index < records_expected &&
                   exp_record[expected_index * RECORD_BEATS][15:0] != beat[15:0]) begin
              expected_index++;
              drops_seen++;
            end
          end
          if (!replay_mode && beat !== exp_record[expected_index*RECORD_BEATS+b]) begin
            $display("TEST FAILED top %s: record %0d beat %0d is %h, model %h", vec_dir,
                     expected_index, b, beat, exp_record[expected_index*RECORD_BEATS+b]);
            $fatal(1);
          end
        end
        // Check the sequence number and time the solve jobs
        if (contiguous_sequence && exp_record[expected_index*RECORD_BEATS][15:0] != 16'(written)) begin
          $display("TEST FAILED top %s: record %0d carries sequence %0d", vec_dir, written,
                   exp_record[expected_index*RECORD_BEATS][15:0]);
          $fatal(1);
        end
        if (!replay_mode && exp_record[expected_index*RECORD_BEATS][23:16] inside {ST_OK, ST_NO_SOURCE}) begin
          if (solves_seen == 0) first_solve_cycle = done;
          else if (done - last_solve_cycle > solve_gap_max) solve_gap_max = done - last_solve_cycle;
          last_solve_cycle = done;
          solves_seen++;
        end

        if (record_status >= 8'h10) error_records++;

        // Log a response taken at the edge that asserted reset with that edge's cycle, so that the
        // replay counts its record before the reset
        if (event_fd != 0)
          $fdisplay(event_fd, "record %0d %0d", written,
                    (done <= last_reset_cycle && cycle > last_reset_cycle) ? last_reset_cycle : cycle);
        if (!replay_mode && expected_index < packets_sent) begin
          latency = done - tlast_cycle[expected_index];
          latency_sum += latency;
          if (latency > LATENCY_NOTE)
            $display("top: record %0d latency %0d cycles, TLAST taken at cycle %0d, written at cycle %0d",
                     expected_index, latency, tlast_cycle[expected_index], done);
          if (latency > latency_max) latency_max = latency;
          if (max_latency_limit != 0 && latency > max_latency_limit) begin
            $display("TEST FAILED top %s: record %0d latency %0d cycles, limit %0d", vec_dir,
                     expected_index, latency, max_latency_limit);
            $fatal(1);
          end
        end
        expected_index++;
        written++;
        records_seen = expected_index;
        if (written % 50 == 0) $display("top: %0d records checked at cycle %0d", written, cycle);
      end
    end
  end

  // Software consumer: frees the ring by moving TAIL up to HEAD, or in
  // partial mode by a random share of the records written, at random times
  initial begin
    logic [APB_DATA_W-1:0] head;
    logic [APB_DATA_W-1:0] tail;
    logic [APB_DATA_W-1:0] unused;
    logic                  error;
    int unsigned           resets_before;
    consumer_rng = seed ^ 32'h6B43_A9B5;
    wait (tb_ready);
    forever begin
      if (!consumer_on) begin
        @(posedge clk);
        continue;
      end
      if (consumer_partial) repeat (1 + consumer_random() % (2 * consumer_period)) @(posedge clk);
      else repeat (consumer_period) @(posedge clk);
      resets_before = reset_count;
      apb_read(REG_RING_HEAD, head);

      // Skip the write when a reset came between, because HEAD is zero again
      apb_lock.get();
      error = 1'b0;
      tail = head;
      if (consumer_partial && head != tail_shadow) tail = tail_shadow + 1 + consumer_random() % (head - tail_shadow);
      if (reset_count == resets_before) begin
        apb_access(1'b1, REG_RING_TAIL, tail, unused, error);
        if (!error) begin
          tail_shadow = tail;
          if (event_fd != 0) $fdisplay(event_fd, "tail %0d %0d", tail, cycle - 1);
        end

        // Enable WATERMARK again, cleared first, once the ring is below the mark
        if (!error && irq_handler_on && watermark_masked && head - tail < watermark_shadow) begin
          apb_access(1'b1, REG_IRQ_STATUS, 32'h1, unused, error);
          if (!error) apb_access(1'b1, REG_IRQ_ENABLE, {24'd0, irq_enable_shadow | 8'h1}, unused, error);
          watermark_masked = 1'b0;
        end
      end
      apb_lock.put();
      if (error) begin
        $display("TEST FAILED top %s: APB write %h <= %h pslverr 1, expected 0", vec_dir,
                 REG_RING_TAIL, tail);
        $fatal(1);
      end
    end
  end

  // Register probe: reads status and counters at random moments in traffic
  // and checks what the interface specification fixes about them. Each
  // counter and pointer only grows between resets, and a register read
  // later must cover one read earlier (ERR_COUNT by REC_COUNT by PKT_COUNT,
  // RING_FULL_EVENTS by RING_STALL_CYCLES, TAIL by HEAD).
  localparam int unsigned PROBE_REGS = 16;
  localparam logic [APB_ADDR_W-1:0] PROBE_ADDR[PROBE_REGS] = '{
      REG_ID,
      REG_VERSION,
      REG_CTRL,
      REG_STATUS,
      REG_EPOCH,
      REG_IRQ_STATUS,
      REG_BANK_STATUS,
      REG_RING_HEAD,
      REG_RING_TAIL,
      REG_RING_FULL_EVENTS,
      REG_RING_STALL_CYCLES,
      REG_RING_DROPS,
      REG_PKT_COUNT,
      REG_REC_COUNT,
      REG_ERR_COUNT,
      REG_RING_SIZE
  };

  task automatic probe_fail(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data,
                            input string rule);
    $display("TEST FAILED top %s: register %h reads %h at cycle %0d, %s", vec_dir, addr, data, cycle,
             rule);
    $fatal(1);
  endtask

  initial begin
    logic [APB_DATA_W-1:0] data;
    logic [APB_DATA_W-1:0] unused;
    logic [APB_ADDR_W-1:0] addr;
    logic                  error;
    logic [APB_DATA_W-1:0] last[logic [APB_ADDR_W-1:0]];
    int unsigned           resets_seen;
    logic [2:0]            state_a;
    logic [2:0]            state_b;
    resets_seen = 0;
    wait (tb_ready);
    forever begin
      if (probe_period == 0) begin
        @(posedge clk);
        continue;
      end
      repeat (1 + probe_random() % (2 * probe_period)) @(posedge clk);
      addr = PROBE_ADDR[probe_random()%PROBE_REGS];

      // Read inside the lock, so that no reset falls between the read and the generation check
      apb_lock.get();
      if (reset_count != resets_seen) begin
        last.delete();
        resets_seen = reset_count;
      end
      apb_access(1'b0, addr, '0, data, error);
      apb_lock.put();
      if (error) probe_fail(addr, data, "with pslverr");
      probe_reads++;

      // Check fixed values and reserved bits
      case (addr)
        REG_ID: if (data != SDW_ID) probe_fail(addr, data, "not the block identifier");
        REG_VERSION: if (data != SDW_VERSION) probe_fail(addr, data, "not the version");
        REG_CTRL: if (data[31:5] != 0) probe_fail(addr, data, "reserved bits set");
        REG_STATUS: begin
          if (data[31:10] != 0) probe_fail(addr, data, "reserved bits set");
          if (data[5:3] > 3'd4) probe_fail(addr, data, "more than four jobs");
          if (data[1] && (data[5:3] != 0 || data[2])) probe_fail(addr, data, "DRAINED with jobs or a packet open");
          if (data[7] && !allow_write_errors) probe_fail(addr, data, "WRITE_ERR without an error response");
        end
        REG_EPOCH: if (data[31:16] != 0) probe_fail(addr, data, "reserved bits set");
        REG_IRQ_STATUS: begin
          if (data[31:8] != 0) probe_fail(addr, data, "reserved bits set");
          if (data[6] && !allow_write_errors) probe_fail(addr, data, "WRITE_ERR without an error response");
          if (data[7] && !allow_drops) probe_fail(addr, data, "DROP in stall mode");
        end
        REG_BANK_STATUS: begin
          state_a = data[2:0];
          state_b = data[6:4];
          if (data[31:16] != 0 || data[3] || data[7]) probe_fail(addr, data, "reserved bits set");
          if (state_a > 3'd4 || state_b > 3'd4) probe_fail(addr, data, "a bank state outside 0 to 4");
          if (data[8] && (data[9] ? state_b : state_a) != 3'd3)
            probe_fail(addr, data, "the active bank not ACTIVE");
          if (data[8] && (data[9] ? state_a : state_b) == 3'd3) probe_fail(addr, data, "two banks ACTIVE");
          if (!data[8] && (state_a == 3'd3 || state_b == 3'd3))
            probe_fail(addr, data, "a bank ACTIVE without ACTIVE_VALID");
        end
        REG_RING_DROPS: if (data != 0 && !allow_drops) probe_fail(addr, data, "drops in stall mode");
        REG_RING_SIZE: if (data[31:5] != 0) probe_fail(addr, data, "reserved bits set");
        default: ;
      endcase

      // Check growth since the last read of the same register
      if (addr inside {REG_EPOCH, REG_RING_HEAD, REG_RING_TAIL, REG_RING_FULL_EVENTS,
                       REG_RING_STALL_CYCLES, REG_PKT_COUNT, REG_REC_COUNT, REG_ERR_COUNT}) begin
        if (last.exists(addr) && data < last[addr]) probe_fail(addr, data, $sformatf("below the %h read before", last[addr]));
      end

      // Check against an earlier read of the register it must cover
      if (addr == REG_REC_COUNT && last.exists(REG_ERR_COUNT) && data < last[REG_ERR_COUNT])
        probe_fail(addr, data, $sformatf("below the ERR_COUNT %h read before", last[REG_ERR_COUNT]));
      if (addr == REG_PKT_COUNT && last.exists(REG_REC_COUNT) && data < last[REG_REC_COUNT])
        probe_fail(addr, data, $sformatf("below the REC_COUNT %h read before", last[REG_REC_COUNT]));
      if (addr == REG_RING_STALL_CYCLES && last.exists(REG_RING_FULL_EVENTS) &&
          data < last[REG_RING_FULL_EVENTS])
        probe_fail(addr, data, $sformatf("below the RING_FULL_EVENTS %h read before",
                                         last[REG_RING_FULL_EVENTS]));
      if (addr == REG_RING_HEAD && last.exists(REG_RING_TAIL) && data < last[REG_RING_TAIL])
        probe_fail(addr, data, $sformatf("below the RING_TAIL %h read before", last[REG_RING_TAIL]));
      if (addr == REG_RING_TAIL && last.exists(REG_RING_HEAD) &&
          longint'(last[REG_RING_HEAD]) - longint'(data) > (longint'(1) << ring_log2))
        probe_fail(addr, data, $sformatf("more than the ring size behind the HEAD %h read before",
                                         last[REG_RING_HEAD]));
      last[addr] = data;
    end
  end

  // Interrupt handler: reads IRQ_STATUS when irq is high, clears the bits it
  // read and logs them. A flip is logged at the cycle irq rose when
  // COMMIT_DONE was the only enabled source set, and otherwise between the
  // last sight of irq low or the last read and this read. WATERMARK is
  // masked once seen, because it is set again every cycle the ring stays at
  // the mark, and the consumer enables it again below the mark.
  initial begin
    logic [APB_DATA_W-1:0] status;
    logic [APB_DATA_W-1:0] unused;
    logic                  error;
    logic [7:0]            enabled;
    longint unsigned       last_low;
    longint unsigned       last_read;
    longint unsigned       seen;
    longint unsigned       read_at;
    logic                  rise;
    int unsigned           resets_before;
    last_low  = 0;
    last_read = 0;
    wait (tb_ready);
    forever begin
      @(posedge clk);
      if (!irq_handler_on) continue;
      if (irq !== 1'b1 || rst_n !== 1'b1) begin
        last_low = cycle;
        continue;
      end
      seen = cycle;
      rise = (last_low + 1 == seen);
      irq_busy = 1'b1;
      resets_before = reset_count;
      apb_lock.get();
      if (reset_count != resets_before) begin
        apb_lock.put();
        irq_busy = 1'b0;
        last_low = cycle;
        continue;
      end
      enabled = irq_enable_shadow;
      apb_access(1'b0, REG_IRQ_STATUS, '0, status, error);
      read_at = cycle - 1;
      if (error || (status[7:0] & enabled) == 0) begin
        $display("TEST FAILED top %s: irq high from cycle %0d, IRQ_STATUS %h with enables %h at cycle %0d",
                 vec_dir, seen, status, enabled, read_at);
        $fatal(1);
      end
      apb_access(1'b1, REG_IRQ_STATUS, status, unused, error);
      if (!error && status[0] && enabled[0]) begin
        apb_access(1'b1, REG_IRQ_ENABLE, {24'd0, enabled & 8'hFE}, unused, error);
        watermark_masked = 1'b1;
      end
      apb_lock.put();
      if (error) begin
        $display("TEST FAILED top %s: the interrupt handler's write gave pslverr", vec_dir);
        $fatal(1);
      end
      for (int source = 0; source < 8; source++) if (status[source]) irq_seen[source]++;
      $fdisplay(event_fd, "irq %0d %0d", status[7:0], read_at);
      if (status[3]) begin
        if (rise && (status[7:0] & enabled) == 8'h08) $fdisplay(event_fd, "flip %0d", seen);
        else $fdisplay(event_fd, "flip_between %0d %0d", last_low > last_read ? last_low : last_read,
                       read_at + 3);
      end
      last_read = read_at;

      // Give irq time to fall after the clear
      repeat (3) @(posedge clk);
      irq_busy = 1'b0;
      last_low = (irq !== 1'b1) ? cycle : last_low;
    end
  end

  // Log epoch flips
  initial begin
    longint unsigned start;
    wait (tb_ready);
    forever begin
      @(posedge clk);
      if (!log_flips || irq !== 1'b1 || rst_n !== 1'b1) continue;
      $fdisplay(event_fd, "flip %0d", cycle);

      // Clear COMMIT_DONE, the only enabled source, before the next flip can come
      apb_write(REG_IRQ_STATUS, 32'h8, 1'b0);
      start = cycle;
      while (irq === 1'b1) begin
        @(posedge clk);
        if (cycle - start > 8) begin
          $display("TEST FAILED top %s: irq still high after clearing COMMIT_DONE", vec_dir);
          $fatal(1);
        end
      end
    end
  end

  // Port monitors, sampled at the falling edge for the rising edge that
  // follows, which they name by the current cycle count
  int unsigned     port_beat = 0;
  longint unsigned first_accept = 0;
  int unsigned     first_beats_seen = 0;
  logic            guard_on = 1'b1;
  longint unsigned guard_start = 0;
  longint unsigned guard_end = 0;
  longint unsigned guard_offered = 0;
  longint unsigned packet_stalls = 0;
  longint unsigned boundary_stalls = 0;
  longint unsigned stream_beats = 0;
  longint unsigned load_grants = 0;
  logic            port_held = 1'b0;
  int unsigned     first_stall_beat = 0;
  longint unsigned first_stall_cycle = 0;

  // Refusals of each packet against the drift hold of the packet before it
  logic            last_beat_seen = 1'b0;
  longint unsigned last_beat_cycle = 0;
  longint          packet_gap = -1;
  longint unsigned packet_refused = 0;
  longint unsigned packet_grant_wait = 0;
  int unsigned     packet_first_refused_beat = 0;
  longint          drift_hold_gap[$];
  longint unsigned drift_hold_refused[$];
  longint unsigned grant_wait[$];
  int unsigned     drift_hold_beat[$];

  always @(negedge clk) begin
    if (!rst_n) begin
      port_beat    = 0;
      port_held    = 1'b0;
      first_accept = 0;
      guard_on     = 1'b1;
      guard_start  = 0;
      guard_end    = 0;
      last_beat_seen = 1'b0;
    end else if (tb_ready) begin
      // Count stalls inside packets and at first beats
      if (s_axis_tvalid && !s_axis_tready) begin
        if (port_beat != 0) begin
          if (packet_stalls == 0) begin
            first_stall_beat  = port_beat;
            first_stall_cycle = cycle;
          end
          packet_stalls++;

          // Split the wait for the grant, before beat 2, from the drift hold
          if (port_beat <= 2) begin
            packet_grant_wait++;
          end else begin
            if (packet_refused == 0) packet_first_refused_beat = port_beat;
            packet_refused++;
          end
        end else begin
          boundary_stalls++;
        end
      end

      // Close each packet with its distance from the last beat before it
      if (s_axis_tvalid && s_axis_tready) begin
        if (port_beat == 0) begin
          packet_gap        = last_beat_seen ? longint'(cycle - last_beat_cycle) : -1;
          packet_refused    = 0;
          packet_grant_wait = 0;
        end
        if (s_axis_tlast) begin
          drift_hold_gap.push_back(packet_gap);
          drift_hold_refused.push_back(packet_refused);
          grant_wait.push_back(packet_grant_wait);
          drift_hold_beat.push_back(packet_first_refused_beat);
          last_beat_seen  = 1'b1;
          last_beat_cycle = cycle;
        end
      end

      // A first beat taken after an abort or a reset waits in the port stage
      // with at most one more beat until ENABLE is written. So does one whose
      // beat 2 still waits well after the abort cycle, when the datapath has
      // dropped its jobs and takes the rest of an aborted packet.
      if (guard_on && guard_end == 0 && s_axis_tvalid && !s_axis_tready && port_beat != 1)
        guard_offered++;
      if (guard_on && guard_end == 0 && port_beat == 2 && s_axis_tvalid && !s_axis_tready &&
          cycle == guard_start + 16)
        port_held = 1'b1;
      if (s_axis_tvalid && s_axis_tready) begin
        stream_beats++;
        if (port_beat == 0) begin
          first_accept = cycle;
          first_beats_seen++;
          port_held = guard_on && guard_end == 0;
          if (m_axi_rready) load_grants++;
        end
        if (guard_on && port_beat >= 2 && port_held && (guard_end == 0 || cycle <= guard_end)) begin
          $display("TEST FAILED top %s: beat %0d of a packet taken at cycle %0d, before the grant that follows an ENABLE write",
                   vec_dir, port_beat, cycle);
          $fatal(1);
        end
        port_beat = s_axis_tlast ? 0 : port_beat + 1;
      end
      if (guard_on && guard_end != 0 && cycle > guard_end) guard_on = 1'b0;

      // Note register writes at the edge that performs them
      if (psel && penable && pwrite && !pready) begin
        if (paddr == REG_ABORT && pwdata[0]) begin
          guard_on    = 1'b1;
          guard_start = cycle;
          guard_end   = 0;
        end
        if (paddr == REG_CTRL && pwdata[0] && guard_on && guard_end == 0) guard_end = cycle + 1;
      end
    end
  end

  // Count read data beats, which only the table loader asks for
  longint unsigned read_beats = 0;

  always @(negedge clk) begin
    if (tb_ready && m_axi_rvalid && m_axi_rready) read_beats++;
  end

  // Check that every write response carries PRDATA zero
  longint unsigned write_responses = 0;

  always @(negedge clk) begin
    if (tb_ready && psel && penable && pwrite && pready) begin
      write_responses++;
      if (prdata !== '0) begin
        $display("TEST FAILED top %s: write response to %h carries PRDATA %h at cycle %0d", vec_dir,
                 paddr, prdata, cycle);
        $fatal(1);
      end
    end
  end

  // Check that tready changes only at a rising edge
  realtime last_rise = 0;
  longint unsigned tready_between_edges = 0;

  always @(posedge clk) last_rise = $realtime;

  always @(s_axis_tready) begin
    if (tb_ready && rst_n === 1'b1 && $realtime != last_rise) begin
      tready_between_edges++;
      if (tready_between_edges == 1)
        $display("top: s_axis_tready changed %0.3f ns after the edge at cycle %0d, with tvalid %0b",
                 $realtime - last_rise, cycle, s_axis_tvalid);
    end
  end

  // Check ports while reset is in force
  logic [1:0] reset_edges = '0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_edges <= '0;
    else if (reset_edges != 2'd2) reset_edges <= reset_edges + 2'd1;
  end

  always @(negedge clk) begin
    if ((tb_ready || reset_watch_on) && reset_edges != 2'd2) begin
      if (s_axis_tready !== 1'b0 || pready !== 1'b0 || m_axi_awvalid !== 1'b0 ||
          m_axi_wvalid !== 1'b0 || m_axi_arvalid !== 1'b0 || m_axi_rready !== 1'b0 ||
          m_axi_bready !== 1'b0) begin
        $display("TEST FAILED top %s: a port handshakes in reset at cycle %0d", vec_dir, cycle);
        $fatal(1);
      end
    end
  end

  // Check the manager channels after each release until a load start is performed, and the IQ
  // port in the first two cycles after reset
  logic            manager_quiet = 1'b0;
  longint unsigned quiet_cycles = 0;
  int unsigned     quiet_windows = 0;

  always @(negedge clk) begin
    if (reset_watch_on) begin
      if (reset_edges != 2'd2) begin
        manager_quiet = 1'b1;
        quiet_cycles  = 0;
      end else if (manager_quiet) begin
        if (m_axi_awvalid !== 1'b0 || m_axi_wvalid !== 1'b0 || m_axi_bready !== 1'b0 ||
            m_axi_arvalid !== 1'b0 || m_axi_rready !== 1'b0) begin
          $display("TEST FAILED top %s: cycle %0d after reset (cycle %0d) has awvalid %b wvalid %b bready %b arvalid %b rready %b before any load start",
                   vec_dir, quiet_cycles + 1, cycle, m_axi_awvalid, m_axi_wvalid, m_axi_bready,
                   m_axi_arvalid, m_axi_rready);
          $fatal(1);
        end
        if (quiet_cycles == 0 && s_axis_tready !== 1'b0) begin
          $display("TEST FAILED top %s: s_axis_tready %b in the first cycle after reset (cycle %0d)", vec_dir,
                   s_axis_tready, cycle);
          $fatal(1);
        end
        if (quiet_cycles == 1 && s_axis_tready !== 1'b1) begin
          $display("TEST FAILED top %s: s_axis_tready %b in the second cycle after reset (cycle %0d)", vec_dir,
                   s_axis_tready, cycle);
          $fatal(1);
        end
        quiet_cycles++;
        if (psel && penable && pwrite && !pready && paddr == REG_LOAD_CTRL && pwdata[1]) begin
          manager_quiet = 1'b0;
          quiet_windows++;
          $display("top: manager channels idle for %0d cycles after reset %0d, up to the load start in cycle %0d",
                   quiet_cycles, quiet_windows, cycle);
        end
      end
    end
  end

  // Check that pready is high exactly in the second access cycle. An access
  // phase that runs into the first cycle after reset counts from there as a
  // setup phase.
  int apb_access_cycles = -1;

  always @(negedge clk) begin
    if (!tb_ready || reset_edges != 2'd2) begin
      apb_access_cycles = -1;
    end else begin
      if (psel && penable) apb_access_cycles++;
      else apb_access_cycles = 0;
      if (pready !== (psel && penable && apb_access_cycles == 2)) begin
        $display("TEST FAILED top %s: pready is %b at cycle %0d, in access cycle %0d", vec_dir, pready,
                 cycle, apb_access_cycles);
        $fatal(1);
      end
    end
  end

  // Drive the setup phase of a full-word transfer
  task automatic drive_setup(input logic write, input logic [APB_ADDR_W-1:0] addr,
                             input logic [APB_DATA_W-1:0] value);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= write ? value : '0;
    pstrb   <= write ? 4'hF : 4'h0;
    pprot   <= 3'b000;
  endtask

  // Log a reset asserted at this edge
  task automatic log_reset_start();
    source_flush = 1'b1;
    reset_count++;
    u_ctx_monitor.log_reset();
    last_reset_cycle = cycle;
    $fdisplay(event_fd, "reset %0d", cycle);
  endtask

  // Drop the packets whose records the reset lost
  task automatic drop_lost_records();
    repeat (2) @(posedge clk);
    records_expected -= packets_granted - records_seen - drops_total;
    lost_to_reset += packets_granted - records_seen - drops_total;
    packets_granted = records_seen + drops_total;
    ring_slot_reset = records_seen;
    error_records_reset = error_records;
    drops_at_reset = drops_total;
    seq_next = '0;
    tail_shadow = '0;
    irq_enable_shadow = '0;
    watermark_shadow = '0;
    watermark_masked = 1'b0;
  endtask

  // Assert reset at the next edge
  task automatic enter_reset();
    @(posedge clk);
    rst_n <= 1'b0;
    log_reset_start();
    $display("top: reset at cycle %0d, %0d packets granted, %0d records", cycle, packets_granted,
             records_seen);
    drop_lost_records();
  endtask

  // Check a transfer that completed after reset and end it
  task automatic end_reset_transfer(input logic write, input logic [APB_ADDR_W-1:0] addr,
                                    input logic [APB_DATA_W-1:0] value, input longint unsigned released,
                                    input longint unsigned done, input string phase);
    if (pslverr !== 1'b0 || (!write && prdata !== value)) begin
      $display("TEST FAILED top %s: %s of %h %s gave %h pslverr %0d, expected %h", vec_dir,
               write ? "write" : "read", addr, phase, prdata, pslverr, value);
      $fatal(1);
    end
    if (done - released != 4) begin
      $display("TEST FAILED top %s: transfer %s completed %0d cycles after release, expected 4",
               vec_dir, phase, done - released);
      $fatal(1);
    end
    @(posedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
    apb_lock.put();
  endtask

  // Read back a register written across a reset
  task automatic read_back(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] value,
                           input string phase);
    logic [APB_DATA_W-1:0] data;
    apb_read(addr, data);
    if (data !== value) begin
      $display("TEST FAILED top %s: %h written %s reads %h", vec_dir, addr, phase, data);
      $fatal(1);
    end
  endtask

  // Reset in traffic, then one read placed against the end of reset
  task automatic reset_and_read(input int unsigned low_cycles, input int unsigned setup_offset,
                                input logic [APB_ADDR_W-1:0] addr,
                                input logic [APB_DATA_W-1:0] expected);
    longint unsigned released;
    longint unsigned done;
    apb_lock.get();
    enter_reset();
    repeat (low_cycles) @(posedge clk);

    // Release, then start the read with its setup phase at the chosen edge
    rst_n <= 1'b1;
    @(negedge clk);
    released = cycle;
    repeat (setup_offset) @(posedge clk);
    drive_setup(1'b0, addr, '0);
    @(posedge clk);
    penable <= 1'b1;
    forever begin
      @(negedge clk);
      if (pready) break;
    end
    done = cycle;
    end_reset_transfer(1'b0, addr, expected, released, done, "after reset");
    $display("top: read %h after reset gave %h, %0d cycles after release", addr, expected,
             done - released);
  endtask

  // Reset in traffic with an access on every port in the first cycle after
  // it: an APB read or write, an IQ first beat and a stray B and R
  task automatic reset_ports(input int unsigned low_cycles, input logic write,
                             input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] value);
    longint unsigned released;
    longint unsigned done;
    apb_lock.get();
    enter_reset();
    u_mem.stray_armed = 1'b1;
    repeat (low_cycles) @(posedge clk);

    // Release and start the transfer with its setup phase in the first cycle after reset
    rst_n <= 1'b1;
    @(negedge clk);
    released = cycle;
    repeat (2) @(posedge clk);
    drive_setup(write, addr, value);
    @(negedge clk);
    if (!s_axis_tvalid || s_axis_tready !== 1'b0 || !m_axi_bvalid || !m_axi_rvalid) begin
      $display("TEST FAILED top %s: first cycle after reset has tvalid %b tready %b bvalid %b rvalid %b, wanted 1 0 1 1",
               vec_dir, s_axis_tvalid, s_axis_tready, m_axi_bvalid, m_axi_rvalid);
      $fatal(1);
    end
    @(posedge clk);
    penable <= 1'b1;
    @(negedge clk);
    if (s_axis_tready !== 1'b1) begin
      $display("TEST FAILED top %s: s_axis_tready low in the second cycle after reset", vec_dir);
      $fatal(1);
    end
    while (!pready) @(negedge clk);
    done = cycle;
    end_reset_transfer(write, addr, value, released, done, "after reset");
    repeat (2) @(posedge clk);
    if (u_mem.stray_armed) begin
      $display("TEST FAILED top %s: the memory offered no stray response after reset", vec_dir);
      $fatal(1);
    end

    // Read a written register back
    if (write) read_back(addr, value, "in the first cycle after reset");
    $display("top: %s %h after reset completed %0d cycles after release, stray B and R left waiting",
             write ? "write" : "read", addr, done - released);
  endtask

  // Place a register write against the first beat of the next packet: the
  // write's first access cycle comes OFFSET cycles after the cycle in which
  // the port takes the beat (-1 to 2)
  task automatic write_at_grant(input logic [APB_ADDR_W-1:0] addr,
                                input logic [APB_DATA_W-1:0] data, input int offset,
                                input int unsigned release_count);
    logic [APB_DATA_W-1:0] status;
    longint unsigned       start;
    longint unsigned       write_at;
    int unsigned           grants_before;
    logic                  error;

    // Park the source at the first beat and wait until a grant is possible
    hold_first_beat = 1'b1;
    packets_released = release_count;
    start = cycle;
    while (!source_parked) begin
      @(posedge clk);
      if (cycle - start > 400000) begin
        $display("TEST FAILED top %s: the source never reached the placed packet", vec_dir);
        $fatal(1);
      end
    end
    do begin
      apb_read(REG_STATUS, status);
      if (cycle - start > 400000) begin
        $display("TEST FAILED top %s: STATUS.ACCEPTING never set before a placed write", vec_dir);
        $fatal(1);
      end
    end while (!status[0]);

    // Release the beat in the setup or an access cycle of the write
    apb_lock.get();
    grants_before = first_beats_seen;
    @(negedge clk);
    if (offset == 2) hold_first_beat = 1'b0;
    @(negedge clk);
    if (offset == 1) hold_first_beat = 1'b0;
    @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= 1'b1;
    paddr   <= addr;
    pwdata  <= data;
    pstrb   <= 4'hF;
    pprot   <= 3'b000;
    @(negedge clk);
    if (offset == 0) hold_first_beat = 1'b0;
    @(posedge clk);
    penable <= 1'b1;
    @(negedge clk);
    if (offset == -1) hold_first_beat = 1'b0;
    write_at = cycle;
    while (!pready) @(negedge clk);
    error = pslverr;
    @(posedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
    apb_lock.put();
    if (error) begin
      $display("TEST FAILED top %s: placed write %h <= %h gave pslverr", vec_dir, addr, data);
      $fatal(1);
    end

    // Compare the write's first access cycle with the cycle that took the first beat
    while (first_beats_seen == grants_before) begin
      @(posedge clk);
      if (cycle - write_at > 100) begin
        $display("TEST FAILED top %s: no grant within 100 cycles of a placed write", vec_dir);
        $fatal(1);
      end
    end
    if (longint'(write_at) - longint'(first_accept) != longint'(offset)) begin
      $display("TEST FAILED top %s: placement missed, first access cycle %0d and first beat taken in cycle %0d, wanted %0d apart",
               vec_dir, write_at, first_accept, offset);
      $fatal(1);
    end
    $display("top: write %h <= %h in cycle %0d, first beat taken in cycle %0d", addr, data, write_at,
             first_accept);
    if (addr == REG_ABORT && event_fd != 0) $fdisplay(event_fd, "abort %0d", write_at);
  endtask

  // Commit the other bank again and again, each loaded from its own image
  task automatic commit_loop(input longint unsigned count);
    logic [APB_DATA_W-1:0] bank_status;
    logic                  bank;
    longint unsigned       start;
    apb_read(REG_BANK_STATUS, bank_status);
    if (!bank_status[8]) begin
      $display("TEST FAILED top %s: commit loop without an active bank", vec_dir);
      $fatal(1);
    end
    bank = bank_status[9];
    for (longint unsigned number = 0; number < count; number++) begin
      bank = !bank;
      apb_write(REG_LOAD_CTRL, {30'd0, 1'b1, bank}, 1'b0);
      apb_write(REG_COMMIT, {31'd0, bank}, 1'b0);
      start = cycle;
      do begin
        apb_read(REG_BANK_STATUS, bank_status);
        if (cycle - start > 20000) begin
          $display("TEST FAILED top %s: commit %0d of the loop did not flip", vec_dir, number);
          $fatal(1);
        end
      end while (!(bank_status[8] && bank_status[9] == bank && bank_status[4*(!bank)+:3] == 3'd0));
      if (event_fd != 0) $fdisplay(event_fd, "flip %0d", cycle);
      if ((number + 1) % 4096 == 0)
        $display("top: %0d of %0d commits of the loop at cycle %0d", number + 1, count, cycle);
    end
  endtask

  // Read BANK_STATUS back to back across the end of a load: start the load, wait until the loader
  // has taken lead_beats read beats and then delay cycles, and read until the bank has ended
  // READY (or FREE) and three reads more. No read may show LOAD_BUSY 0 with a bank LOADING.
  longint unsigned last_read_beat_cycle = 0;
  int unsigned     load_offset_hits[int];

  always @(negedge clk) begin
    if (tb_ready && m_axi_rvalid && m_axi_rready) last_read_beat_cycle = cycle;
  end

  // Count the read beats requested and not yet returned
  longint          read_outstanding = 0;
  longint unsigned last_ar_cycle = 0;

  always @(negedge clk) begin
    if (!rst_n) begin
      read_outstanding = 0;
    end else begin
      if (m_axi_arvalid && m_axi_arready) begin
        read_outstanding += longint'(m_axi_arlen) + 1;
        last_ar_cycle = cycle;
      end
      if (m_axi_rvalid && m_axi_rready) read_outstanding--;
    end
  end

  task automatic load_watch(input logic bank, input longint unsigned lead_beats, input int unsigned delay,
                            input logic failing);
    logic [APB_DATA_W-1:0] data;
    logic [2:0]            state;
    logic [2:0]            final_state;
    longint unsigned       base;
    longint unsigned       start;
    longint unsigned       access_cycle[$];
    logic [APB_DATA_W-1:0] access_data[$];
    int unsigned           after_final;
    longint                offset;
    string                 outcome;
    final_state = failing ? 3'd0 : 3'd2;
    base = read_beats;
    apb_write(REG_LOAD_CTRL, {30'd0, 1'b1, bank}, 1'b0);
    start = cycle;
    while (read_beats - base < lead_beats) begin
      @(posedge clk);
      if (cycle - start > 100000) begin
        $display("TEST FAILED top %s: the load took %0d of %0d beats", vec_dir, read_beats - base, lead_beats);
        $fatal(1);
      end
    end

    // Reads with no idle cycle between them, each setup phase right after the last access cycle
    apb_lock.get();
    repeat (delay) @(posedge clk);
    after_final = 0;
    @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= 1'b0;
    paddr   <= REG_BANK_STATUS;
    pwdata  <= '0;
    pstrb   <= 4'h0;
    pprot   <= 3'b000;
    forever begin
      @(posedge clk);
      penable <= 1'b1;
      @(negedge clk);
      access_cycle.push_back(cycle);
      while (!pready) @(negedge clk);
      data = prdata;
      access_data.push_back(data);
      if (pslverr) begin
        $display("TEST FAILED top %s: BANK_STATUS read gave pslverr", vec_dir);
        $fatal(1);
      end
      if (!data[12] && (data[2:0] == 3'd1 || data[6:4] == 3'd1)) begin
        $display("TEST FAILED top %s: BANK_STATUS reads %h in the read whose first access cycle is %0d, LOAD_BUSY 0 with a bank LOADING (the loader's latest read beat was taken in cycle %0d)",
                 vec_dir, data, access_cycle[$], last_read_beat_cycle);
        $fatal(1);
      end
      state = bank ? data[6:4] : data[2:0];
      if (after_final != 0 && (state != final_state || data[12])) begin
        $display("TEST FAILED top %s: BANK_STATUS reads %h in cycle %0d, after it had shown the end of the load",
                 vec_dir, data, access_cycle[$]);
        $fatal(1);
      end
      if (state == final_state && !data[12]) after_final++;
      if (after_final == 4) break;
      if (access_cycle.size() > 4000) begin
        $display("TEST FAILED top %s: bank %0d did not end the load, BANK_STATUS %h", vec_dir, bank, data);
        $fatal(1);
      end
      @(posedge clk);
      penable <= 1'b0;
    end
    @(posedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
    apb_lock.put();

    // Place every read against the last read beat of the load
    if (failing) outcome = "failed";
    else outcome = "completed";
    $display("top: load of bank %0d %s, %0d read beats, the last in cycle %0d, %0d reads of BANK_STATUS",
             bank, outcome, read_beats - base, last_read_beat_cycle, access_cycle.size());
    foreach (access_cycle[index]) begin
      offset = longint'(access_cycle[index]) - longint'(last_read_beat_cycle);
      if (offset >= -3 && offset <= 8)
        $display("top: BANK_STATUS %h, first access cycle %0d after the last read beat", access_data[index],
                 offset);
      if (offset >= -50 && offset <= 50) load_offset_hits[int'(failing) * 1000 + int'(offset)]++;
    end
  endtask

  // Require a read at every offset from low to high over the loads of one kind so far
  task automatic load_offsets_check(input int low, input int high, input logic failing);
    for (int offset = low; offset <= high; offset++) begin
      if (!load_offset_hits.exists(int'(failing) * 1000 + offset)) begin
        $display("TEST FAILED top %s: no BANK_STATUS read had its first access cycle %0d cycles after the last read beat of a load (failed loads %0d)",
                 vec_dir, offset, failing);
        $fatal(1);
      end
    end
    $display("top: BANK_STATUS was read at every offset from %0d to %0d of the end of a load (failed loads %0d)", low,
             high, failing);
  endtask

  // Read BANK_STATUS back to back from the edge after a load start to three reads past the end of
  // the load. Every read must show the loader's bank LOADING exactly while LOAD_BUSY is 1, with
  // m_axi_rready equal to LOAD_BUSY in its first access cycle. A start of REFUSE_BANK can be
  // written after REFUSE_AT reads, and the poll can stop after STOP_AT reads with the load running.
  task automatic load_poll(input logic bank, input logic [2:0] final_state, input logic [1:0] final_cause,
                           input int unsigned delay, input int refuse_at, input logic refuse_bank,
                           input int stop_at);
    logic [APB_DATA_W-1:0] status_before;
    logic [APB_DATA_W-1:0] data;
    logic [2:0]            state;
    logic [2:0]            other_state;
    logic [2:0]            first_state;
    logic [1:0]            cause;
    logic                  busy;
    logic                  error;
    logic                  rready_seen;
    logic                  refused;
    logic                  ended;
    int unsigned           kind;
    int unsigned           reads;
    int unsigned           loading_reads;
    int unsigned           after_end;
    int unsigned           rready_mismatches;
    int unsigned           tail_reads;
    longint                tail_outstanding;
    longint unsigned       tail_last;
    longint unsigned       tail_longest;
    longint unsigned       access_at;
    longint unsigned       start_at;
    apb_read(REG_BANK_STATUS, status_before);
    other_state = bank ? status_before[2:0] : status_before[6:4];
    first_state = bank ? status_before[6:4] : status_before[2:0];
    refused = 1'b0;
    ended = 1'b0;
    reads = 0;
    loading_reads = 0;
    after_end = 0;
    rready_mismatches = 0;
    tail_reads = 0;
    tail_last = 0;
    tail_longest = 0;

    // Write the start, then read with each setup phase right after the last access cycle
    apb_lock.get();
    repeat (delay) @(posedge clk);
    kind = 0;
    @(posedge clk);
    drive_setup(1'b1, REG_LOAD_CTRL, {30'd0, 1'b1, bank});
    forever begin
      @(posedge clk);
      penable <= 1'b1;
      @(negedge clk);
      rready_seen = m_axi_rready;
      tail_outstanding = read_outstanding;
      access_at = cycle;
      while (!pready) @(negedge clk);
      data  = prdata;
      error = pslverr;

      // Check the transfer
      if (kind == 0) begin
        start_at = access_at;
        if (error) begin
          $display("TEST FAILED top %s: load start of bank %0d refused, BANK_STATUS was %h", vec_dir, bank,
                   status_before);
          $fatal(1);
        end
      end else if (kind == 2) begin
        if (!error) begin
          $display("TEST FAILED top %s: start of bank %0d accepted in cycle %0d while the loader ran", vec_dir,
                   refuse_bank, access_at);
          $fatal(1);
        end
        refused = 1'b1;
        $display("top: start of bank %0d refused with pslverr in cycle %0d, %0d reads into the load",
                 refuse_bank, access_at, loading_reads);
      end else begin
        reads++;
        busy  = data[12];
        state = bank ? data[6:4] : data[2:0];
        cause = data[15:14];
        if (error || data[31:16] != 0 || data[3] || data[7]) begin
          $display("TEST FAILED top %s: BANK_STATUS read in cycle %0d gave %h pslverr %0d", vec_dir, access_at,
                   data, error);
          $fatal(1);
        end
        if (!busy && (data[2:0] == 3'd1 || data[6:4] == 3'd1)) begin
          $display("TEST FAILED top %s: BANK_STATUS %h in cycle %0d, LOAD_BUSY 0 with a bank LOADING", vec_dir,
                   data, access_at);
          $fatal(1);
        end
        if (busy && ((data[13] ? data[6:4] : data[2:0]) != 3'd1 || (data[13] ? data[2:0] : data[6:4]) == 3'd1)) begin
          $display("TEST FAILED top %s: BANK_STATUS %h in cycle %0d, LOAD_BUSY 1 without the bank of LOAD_BANK alone LOADING",
                   vec_dir, data, access_at);
          $fatal(1);
        end
        if (busy && !rready_seen && tail_outstanding == 0) begin
          tail_reads++;
          tail_last = access_at;
          if (access_at - last_read_beat_cycle > tail_longest) tail_longest = access_at - last_read_beat_cycle;
        end else if (busy !== rready_seen) begin
          rready_mismatches++;
          $display("top: BANK_STATUS %h in cycle %0d, LOAD_BUSY %0b while m_axi_rready is %b, %0d cycles after the start, %0d read beats outstanding",
                   data, access_at, busy, rready_seen, access_at - start_at, tail_outstanding);
        end
        if (data[13] != bank || (bank ? data[2:0] : data[6:4]) != other_state || data[11:8] != status_before[11:8]) begin
          $display("TEST FAILED top %s: BANK_STATUS %h in cycle %0d during a load of bank %0d, %h before it",
                   vec_dir, data, access_at, bank, status_before);
          $fatal(1);
        end

        // Follow the bank from LOADING to its final state, which it must keep
        if (!ended && state == 3'd1 && busy) begin
          loading_reads++;
          if (cause != (refused ? 2'd1 : 2'd0)) begin
            $display("TEST FAILED top %s: BANK_STATUS %h in cycle %0d, LOAD_CAUSE %0d while loading, %0d wanted",
                     vec_dir, data, access_at, cause, refused ? 1 : 0);
            $fatal(1);
          end
        end else begin
          if (loading_reads == 0) begin
            $display("TEST FAILED top %s: BANK_STATUS %h in the first read after the start (cycle %0d), bank %0d not LOADING",
                     vec_dir, data, access_at, bank);
            $fatal(1);
          end
          if (!ended)
            $display("top: bank %0d LOADING in %0d reads from cycle %0d, then BANK_STATUS %h in cycle %0d",
                     bank, loading_reads, start_at, data, access_at);
          ended = 1'b1;
          if (state != final_state || busy || cause != final_cause) begin
            $display("TEST FAILED top %s: BANK_STATUS %h in cycle %0d, bank %0d state %0d cause %0d busy %0b at the end, wanted state %0d cause %0d",
                     vec_dir, data, access_at, bank, state, cause, busy, final_state, final_cause);
            $fatal(1);
          end
          after_end++;
        end
        if (reads > 6000) begin
          $display("TEST FAILED top %s: bank %0d did not end the load, BANK_STATUS %h", vec_dir, bank, data);
          $fatal(1);
        end
      end

      // Choose the next transfer
      if (after_end == 4 || (stop_at >= 0 && !ended && loading_reads == stop_at)) break;
      kind = (refuse_at >= 0 && !refused && !ended && loading_reads == refuse_at) ? 2 : 1;
      if (refuse_at >= 0 && !refused && ended) begin
        $display("TEST FAILED top %s: the load ended before the start placed after %0d reads", vec_dir,
                 refuse_at);
        $fatal(1);
      end
      @(posedge clk);
      penable <= 1'b0;
      pwrite  <= kind == 2;
      paddr   <= kind == 2 ? REG_LOAD_CTRL : REG_BANK_STATUS;
      pwdata  <= kind == 2 ? {30'd0, 1'b1, refuse_bank} : '0;
      pstrb   <= kind == 2 ? 4'hF : 4'h0;
    end
    @(posedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
    apb_lock.put();
    if (tail_reads != 0 && last_ar_cycle > tail_last) begin
      $display("TEST FAILED top %s: a read burst was requested in cycle %0d, after m_axi_rready fell in the load of bank %0d",
               vec_dir, last_ar_cycle, bank);
      $fatal(1);
    end
    if (tail_reads != 0)
      $display("top: %0d reads with LOAD_BUSY 1 after the last read beat and m_axi_rready low, up to %0d cycles after that beat",
               tail_reads, tail_longest);
    if (rready_mismatches != 0) begin
      $display("TEST FAILED top %s: %0d reads of BANK_STATUS in the load of bank %0d with LOAD_BUSY other than m_axi_rready",
               vec_dir, rready_mismatches, bank);
      $fatal(1);
    end
    if (stop_at >= 0)
      $display("top: poll of bank %0d stopped after %0d reads with the load running, at cycle %0d", bank,
               loading_reads, cycle);
    else
      $display("top: load of bank %0d from state %0d ended in state %0d with cause %0d, %0d reads, m_axi_rready equal to LOAD_BUSY up to the last read beat",
               bank, first_state, final_state, final_cause, reads);
  endtask

  // Reset with a transfer in its access phase, optionally asserted again one edge after the release,
  // so that the block never leaves reset in between. The transfer is held through reset and must
  // complete four cycles after the last release.
  task automatic reset_watch(input int unsigned low_cycles, input logic again, input logic write,
                             input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] value);
    longint unsigned released;
    longint unsigned done;
    apb_lock.get();
    @(posedge clk);
    drive_setup(write, addr, value);

    // Assert reset at the edge that begins the access phase
    @(posedge clk);
    penable <= 1'b1;
    rst_n   <= 1'b0;
    log_reset_start();
    $display("top: reset at cycle %0d with a transfer in its access phase, arvalid %b rready %b awvalid %b wvalid %b bready %b, %0d packets granted, %0d records",
             cycle, m_axi_arvalid, m_axi_rready, m_axi_awvalid, m_axi_wvalid, m_axi_bready, packets_granted,
             records_seen);
    drop_lost_records();
    repeat (low_cycles) @(posedge clk);
    if (again) begin
      rst_n <= 1'b1;
      @(posedge clk);
      rst_n <= 1'b0;
      $display("top: reset asserted again at cycle %0d, one edge after its release", cycle);
      repeat (low_cycles) @(posedge clk);
    end

    // Release and let the held transfer complete
    rst_n <= 1'b1;
    @(negedge clk);
    released = cycle;
    while (!pready) begin
      @(negedge clk);
      if (cycle - released > 20) begin
        $display("TEST FAILED top %s: the transfer held through reset did not complete", vec_dir);
        $fatal(1);
      end
    end
    done = cycle;
    end_reset_transfer(write, addr, value, released, done, "held through reset");
    if (write) read_back(addr, value, "through reset");
    $display("top: %s %h held through reset completed %0d cycles after release", write ? "write" : "read",
             addr, done - released);
  endtask

  // Allow refusals inside a packet only in the drift hold window after the packet before it, and
  // a wait for the grant only from packet grant_free + 1 of the group on
  task automatic hold_check(input longint unsigned beats, input longint unsigned window,
                            input longint unsigned limit, input int unsigned grant_free);
    longint unsigned refused_total = 0;
    longint unsigned refused_max = 0;
    int unsigned held = 0;
    int unsigned outside = 0;
    int unsigned over = 0;
    int unsigned early_waits = 0;
    for (int i = 0; i < drift_hold_gap.size(); i++) begin
      if (grant_wait[i] != 0) begin
        $display("top: packet %0d of the group waited %0d cycles for its grant", i + 1, grant_wait[i]);
        if (i < int'(grant_free)) early_waits++;
      end
      refused_total += drift_hold_refused[i];
      if (drift_hold_refused[i] > refused_max) refused_max = drift_hold_refused[i];
      if (drift_hold_refused[i] == 0) continue;
      held++;
      $display("top: packet %0d of the group refused for %0d cycles from beat %0d, first beat %0d cycles after the last beat before it",
               i + 1, drift_hold_refused[i], drift_hold_beat[i], drift_hold_gap[i]);
      if (drift_hold_gap[i] < 0 || drift_hold_gap[i] > longint'(window)) outside++;
      if (drift_hold_refused[i] > limit) over++;
    end
    $display("top: %0d beats in %0d packets, %0d refused cycles inside %0d packets (at most %0d in one), %0d at first beats",
             stream_beats, drift_hold_gap.size(), refused_total, held, refused_max, boundary_stalls);
    if (stream_beats < beats || boundary_stalls != 0 || outside != 0 || over != 0 || early_waits != 0) begin
      $display("TEST FAILED top %s: %0d beats (at least %0d wanted), %0d refused first beats, %0d packets refused outside the %0d-cycle hold window, %0d refused for more than %0d cycles, %0d of the first %0d packets waited for the grant",
               vec_dir, stream_beats, beats, boundary_stalls, outside, window, over, limit, early_waits, grant_free);
      $fatal(1);
    end
  endtask

  // Wait until every released packet has retired, then count the records
  // dropped after the last one written. Two reads of STATUS in a row must show
  // no job, no open packet and ACCEPTING, so that no first beat waits in the
  // port stage.
  task automatic settle_drops();
    logic [APB_DATA_W-1:0] status;
    longint unsigned       start;
    int unsigned           idle_reads;
    int unsigned           trailing;
    while (packets_sent < packets_released) @(posedge clk);
    start = cycle;
    idle_reads = 0;
    while (idle_reads < 2) begin
      apb_read(REG_STATUS, status);
      if (status[5:3] == 0 && !status[2] && status[0]) idle_reads++;
      else idle_reads = 0;
      if (cycle - start > 400000) begin
        $display("TEST FAILED top %s: the engine did not become idle to count drops", vec_dir);
        $fatal(1);
      end
    end
    repeat (8) @(posedge clk);
    if (packets_granted < records_seen + drops_total) begin
      $display("TEST FAILED top %s: %0d records and %0d drops for %0d first beats taken", vec_dir, records_seen,
               drops_total, packets_granted);
      $fatal(1);
    end
    trailing = packets_granted - records_seen - drops_total;
    drops_total += trailing;
    records_expected -= trailing;
    seq_next += 16'(trailing);
    $display("top: idle at cycle %0d, %0d records dropped in all, %0d of them after the last record written",
             cycle, drops_total, trailing);
  endtask

  // Command script
  task automatic run_commands();
    int fd;
    string op;
    logic [APB_DATA_W-1:0] addr;
    logic [APB_DATA_W-1:0] value;
    logic [APB_DATA_W-1:0] mask;
    logic [APB_DATA_W-1:0] data;
    longint unsigned count;
    longint unsigned start;
    longint unsigned window;
    longint unsigned hold_limit;
    int unsigned     grant_free;
    int offset;
    int stop_reads;
    int line_no;
    logic error;
    fd = $fopen({vec_dir, "/cmd.txt"}, "r");
    if (fd == 0) $fatal(1, "TEST FAILED top: missing cmd.txt");
    line_no = 0;
    while ($fscanf(fd, "%s", op) == 1) begin
      line_no++;
      case (op)
        "write": begin
          void'($fscanf(fd, "%h %h", addr, value));
          apb_write(APB_ADDR_W'(addr), value, 1'b0);
        end
        "write_err": begin
          void'($fscanf(fd, "%h %h", addr, value));
          apb_write(APB_ADDR_W'(addr), value, 1'b1);
        end
        "write_strobe": begin
          void'($fscanf(fd, "%h %h %h", addr, value, mask));
          // Set the strobes under the lock, so the consumer's own writes keep all four
          apb_lock.get();
          write_strobe = 4'(mask);
          apb_access(1'b1, APB_ADDR_W'(addr), value, data, error);
          write_strobe = 4'hF;
          apb_lock.put();
          if (!error) begin
            $display("TEST FAILED top %s: write %h <= %h with strobes %h completed without pslverr", vec_dir,
                     addr, value, mask);
            $fatal(1);
          end
        end
        "read_err": begin
          void'($fscanf(fd, "%h %h", addr, value));
          apb_lock.get();
          apb_access(1'b0, APB_ADDR_W'(addr), '0, data, error);
          apb_lock.put();
          if (!error || data !== value) begin
            $display("TEST FAILED top %s: read %h gave %h pslverr %0d, expected %h with pslverr", vec_dir,
                     addr, data, error, value);
            $fatal(1);
          end
        end
        "read": begin
          void'($fscanf(fd, "%h %h %h", addr, value, mask));
          apb_read(APB_ADDR_W'(addr), data);
          if ((data & mask) != (value & mask)) begin
            $display("TEST FAILED top %s: read %h is %h, expected %h under mask %h", vec_dir,
                     addr, data, value, mask);
            $fatal(1);
          end
        end
        "read_min": begin
          void'($fscanf(fd, "%h %d", addr, count));
          apb_read(APB_ADDR_W'(addr), data);
          $display("top: register %h reads %0d, at least %0d required", addr, data, count);
          if (longint'(data) < count) begin
            $display("TEST FAILED top %s: register %h is %0d, below %0d", vec_dir, addr, data,
                     count);
            $fatal(1);
          end
        end
        "poll_min": begin
          void'($fscanf(fd, "%h %d %d", addr, value, count));
          start = cycle;
          do begin
            apb_read(APB_ADDR_W'(addr), data);
            if (cycle - start > count) begin
              $display("TEST FAILED top %s: poll of %h for at least %0d timed out at %0d", vec_dir,
                       addr, value, data);
              $fatal(1);
            end
          end while (data < value);
          $display("top: register %h reads %0d at cycle %0d, at least %0d required", addr, data,
                   cycle, value);
        end
        "poll": begin
          void'($fscanf(fd, "%h %h %h %d", addr, value, mask, count));
          start = cycle;
          do begin
            apb_read(APB_ADDR_W'(addr), data);
            if (cycle - start > count) begin
              $display("TEST FAILED top %s: poll of %h for %h under %h timed out", vec_dir, addr,
                       value, mask);
              $fatal(1);
            end
          end while ((data & mask) != (value & mask));
        end
        "wait": begin
          void'($fscanf(fd, "%d", count));
          repeat (count) @(posedge clk);
        end
        "send": begin
          void'($fscanf(fd, "%d", count));
          packets_released = int'(count);
        end
        "wait_sent": begin
          void'($fscanf(fd, "%d", count));
          while (packets_sent < count) @(posedge clk);
        end
        "wait_records": begin
          void'($fscanf(fd, "%d", count));
          while (records_seen < count) @(posedge clk);
        end
        "wait_done": begin
          if (allow_drops) settle_drops();
          while (records_seen + drops_total + lost_to_reset < packets_sent) @(posedge clk);
        end
        "consumer_partial": begin
          void'($fscanf(fd, "%d", count));
          consumer_partial = (count != 0);
        end
        "wait_irq": begin
          while (irq !== 1'b1) @(posedge clk);
        end
        "consumer": begin
          void'($fscanf(fd, "%d", count));
          consumer_period = int'(count);
          consumer_on = (count != 0);
        end
        "write_error_next": begin
          u_mem.write_errors_to_inject++;
        end
        "read_error_next": begin
          u_mem.read_errors_to_inject++;
        end
        "reset": begin
          void'($fscanf(fd, "%d %d %h %h", count, start, addr, value));
          reset_and_read(int'(count), int'(start), APB_ADDR_W'(addr), value);
        end
        "abort": begin
          apb_write(REG_ABORT, 32'h1, 1'b0);
          if (event_fd != 0) $fdisplay(event_fd, "abort %0d", guard_start);
        end
        "read_error_after": begin
          void'($fscanf(fd, "%d", count));
          u_mem.read_bursts_to_skip = int'(count);
          u_mem.read_errors_to_inject++;
        end
        "wait_aw": begin
          do @(posedge clk); while (!(m_axi_awvalid && m_axi_awready));
        end
        "note": begin
          void'($fgets(op, fd));
          $display("top: cycle %0d,%s", cycle, op.substr(0, op.len() - 2));
        end
        "irq": begin
          void'($fscanf(fd, "%d", count));
          @(negedge clk);
          if (irq !== 1'(count)) begin
            $display("TEST FAILED top %s: irq is %b at cycle %0d, expected %0d", vec_dir, irq, cycle,
                     count);
            $fatal(1);
          end
        end
        "records_now": begin
          void'($fscanf(fd, "%d", count));
          if (records_seen != count) begin
            $display("TEST FAILED top %s: %0d records at cycle %0d, expected %0d", vec_dir,
                     records_seen, cycle, count);
            $fatal(1);
          end
        end
        "write_at_grant": begin
          void'($fscanf(fd, "%h %h %d %d", addr, value, offset, count));
          write_at_grant(APB_ADDR_W'(addr), value, offset, int'(count));
        end
        "mem_ready": begin
          void'($fscanf(fd, "%d", count));
          mem_ready_percent = 8'(count);
        end
        "probe": begin
          void'($fscanf(fd, "%d", count));
          probe_period = int'(count);
        end
        "stream_ready": begin
          void'($fscanf(fd, "%d", count));
          stream_ready_percent = int'(count);
        end
        "mid_cycle": begin
          void'($fscanf(fd, "%d", count));
          mid_cycle_drive = (count != 0);
        end
        "stalls_clear": begin
          packet_stalls = 0;
          boundary_stalls = 0;
          stream_beats = 0;
          drift_hold_gap.delete();
          drift_hold_refused.delete();
          grant_wait.delete();
          drift_hold_beat.delete();
        end
        "hold_check": begin
          if ($fscanf(fd, "%d %d %d %d", count, window, hold_limit, grant_free) != 4)
            $fatal(1, "TEST FAILED top: hold_check on line %0d needs beats, window, limit and free grants",
                   line_no);
          hold_check(count, window, hold_limit, grant_free);
        end
        "stalls_check": begin
          void'($fscanf(fd, "%d", count));
          $display("top: %0d beats, %0d stalled cycles inside packets, %0d at first beats",
                   stream_beats, packet_stalls, boundary_stalls);
          if (packet_stalls != 0)
            $display("top: the first stall inside a packet was at beat %0d in cycle %0d",
                     first_stall_beat, first_stall_cycle);
          if (stream_beats < count || packet_stalls != 0 || boundary_stalls != 0) begin
            $display("TEST FAILED top %s: %0d beats (at least %0d wanted) with %0d stalled cycles inside packets and %0d at first beats",
                     vec_dir, stream_beats, count, packet_stalls, boundary_stalls);
            $fatal(1);
          end
        end
        "guard_check": begin
          void'($fscanf(fd, "%d", count));
          $display("top: a first beat was offered for %0d cycles with grants refused", guard_offered);
          if (guard_offered < count) begin
            $display("TEST FAILED top %s: a first beat offered for %0d cycles between abort and ENABLE, at least %0d wanted",
                     vec_dir, guard_offered, count);
            $fatal(1);
          end
          guard_offered = 0;
        end
        "read_beats_clear": begin
          read_beats = 0;
        end
        "read_beats_check": begin
          void'($fscanf(fd, "%d", count));
          $display("top: %0d read beats since the last clear, %0d expected", read_beats, count);
          if (read_beats != count) begin
            $display("TEST FAILED top %s: the loader read %0d beats, the image has %0d", vec_dir, read_beats,
                     count);
            $fatal(1);
          end
        end
        "load_grants_clear": begin
          load_grants = 0;
        end
        "load_grants_check": begin
          void'($fscanf(fd, "%d", count));
          $display("top: %0d first beats taken while a load ran", load_grants);
          if (load_grants < count) begin
            $display("TEST FAILED top %s: %0d first beats taken while the load of a committed bank ran, at least %0d wanted",
                     vec_dir, load_grants, count);
            $fatal(1);
          end
        end
        "log_flips": begin
          void'($fscanf(fd, "%d", count));
          log_flips = (count != 0);
        end
        "reset_ports": begin
          void'($fscanf(fd, "%d %d %h %h", count, offset, addr, value));
          reset_ports(int'(count), offset != 0, APB_ADDR_W'(addr), value);
        end
        "load_watch": begin
          if ($fscanf(fd, "%d %d %d %d", value, count, offset, mask) != 4)
            $fatal(1, "TEST FAILED top: load_watch on line %0d needs bank, beats, delay and outcome", line_no);
          load_watch(value[0], count, int'(offset), mask[0]);
        end
        "load_offsets_check": begin
          if ($fscanf(fd, "%d %d %d", offset, window, mask) != 3)
            $fatal(1, "TEST FAILED top: load_offsets_check on line %0d needs two offsets and the outcome", line_no);
          load_offsets_check(offset, int'(window), mask[0]);
        end
        "load_poll": begin
          if ($fscanf(fd, "%d %d %d %d %d %d %d", value, mask, count, window, offset, start, stop_reads) != 7)
            $fatal(1, "TEST FAILED top: load_poll on line %0d needs bank, state, cause, delay, refusal, its bank and stop",
                   line_no);
          load_poll(value[0], mask[2:0], count[1:0], int'(window), offset, start[0], stop_reads);
        end
        "read_error_beat": begin
          void'($fscanf(fd, "%d", count));
          u_mem.read_beats_taken = 0;
          u_mem.read_error_beat = longint'(count);
        end
        "wait_bready": begin
          do @(negedge clk); while (!(m_axi_bready && !m_axi_bvalid));
        end
        "reset_watch": begin
          if ($fscanf(fd, "%d %d %d %h %h", count, mask, offset, addr, value) != 5)
            $fatal(1, "TEST FAILED top: reset_watch on line %0d needs low cycles, again, write, address and value",
                   line_no);
          reset_watch(int'(count), mask[0], offset != 0, APB_ADDR_W'(addr), value);
        end
        "commit_loop": begin
          void'($fscanf(fd, "%d", count));
          commit_loop(count);
        end
        "end": begin
          break;
        end
        default: $fatal(1, "TEST FAILED top: unknown command %s on line %0d", op, line_no);
      endcase
    end
    $fclose(fd);
  endtask

  // Compare the counters with the records of the last reset segment
  task automatic check_final_counters();
    logic [APB_DATA_W-1:0] data;
    int unsigned           records;
    int unsigned           errors;
    int unsigned           drops;
    records = records_seen - ring_slot_reset;
    errors  = error_records - error_records_reset;
    drops   = replay_mode ? drops_total - drops_at_reset : 0;
    probe_period = 0;
    apb_read(REG_PKT_COUNT, data);
    if (data != records + drops)
      probe_fail(REG_PKT_COUNT, data, $sformatf("after %0d records and %0d drops", records, drops));
    apb_read(REG_REC_COUNT, data);
    if (data != records + drops)
      probe_fail(REG_REC_COUNT, data, $sformatf("after %0d records and %0d drops", records, drops));

    // A dropped record counts in ERR_COUNT by its status, which only the replay knows
    apb_read(REG_ERR_COUNT, data);
    if (data < errors || data > errors + drops)
      probe_fail(REG_ERR_COUNT, data, $sformatf("after %0d error records and %0d drops", errors, drops));
    if (event_fd != 0) $fdisplay(event_fd, "errcount %0d %0d", data, cycle);
    apb_read(REG_RING_HEAD, data);
    if (data != records) probe_fail(REG_RING_HEAD, data, $sformatf("after %0d records", records));
    apb_read(REG_RING_DROPS, data);
    if (data != 0 && !allow_drops) probe_fail(REG_RING_DROPS, data, "in stall mode");
    if (replay_mode && allow_drops && data != drops)
      probe_fail(REG_RING_DROPS, data, $sformatf("after %0d drops", drops));
    apb_read(REG_STATUS, data);
    if (data[5:3] != 0 || data[2] || data[9] || data[7])
      probe_fail(REG_STATUS, data, "jobs, a packet, an abort or a write error left at the end");
    $display("top: %0d register reads of the probe passed; the last segment's %0d records, %0d of them errors, and %0d drops match PKT_COUNT, REC_COUNT, ERR_COUNT, RING_HEAD and RING_DROPS",
             probe_reads, records, errors, drops);
  endtask

  // Main sequence
  initial begin
    logic [APB_DATA_W-1:0] unused;
    if (!$value$plusargs("vec_dir=%s", vec_dir)) $fatal(1, "TEST FAILED top: no +vec_dir");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    iq_rng = seed;
    probe_rng = seed ^ 32'h3C6E_F372;
    mem_seed = seed ^ 32'h5A5A_1234;
    mem_ready_percent = 8'd70;
    stream_ready_percent = 100;
    watchdog_cycles = 2_000_000;
    ring_log2 = 4;
    ring_base = '0;
    max_latency_limit = 0;
    allow_drops = 1'b0;
    drops_expected = -1;
    ctx_writes_expected = 0;
    max_solve_interval = 0;
    solves_seen = 0;
    solve_gap_max = 0;
    ingest_stall_cycles = 0;
    contiguous_sequence = 1'b0;
    consumer_on = 1'b0;
    consumer_period = 0;
    packets_released = 0;
    packets_sent = 0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    // Give the asynchronous reset a real falling edge at time zero
    rst_n = 1'b1;
    #1ps rst_n = 1'b0;
    read_files();
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    tb_ready = 1'b1;

    run_commands();

    // Drain: every expected record must arrive
    while (records_seen < records_expected) @(posedge clk);
    repeat (200) @(posedge clk);
    if (u_mem.done_addr.size() != 0) begin
      $display("TEST FAILED top %s: extra record written", vec_dir);
      $fatal(1);
    end
    if (packets_sent != packets_total) begin
      $display("TEST FAILED top %s: %0d of %0d packets sent", vec_dir, packets_sent, packets_total);
      $fatal(1);
    end
    if (records_seen != 0 && !replay_mode) begin
      $display("top: latency max %0d cycles, mean %0d cycles over %0d records", latency_max,
               latency_sum / records_seen, records_seen);
    end
    if (allow_drops) $display("top: %0d records dropped", drops_seen);
    if (drops_expected >= 0 && drops_seen != drops_expected) begin
      $display("TEST FAILED top %s: %0d records dropped, expected %0d", vec_dir, drops_seen,
               drops_expected);
      $fatal(1);
    end
    if (irq_handler_on) begin
      while (irq_busy || irq === 1'b1) @(posedge clk);
      $display("top: interrupt handler saw WATERMARK %0d, LOAD_DONE %0d, LOAD_ERR %0d, COMMIT_DONE %0d, COMMIT_ERR %0d, DRAINED %0d, WRITE_ERR %0d, DROP %0d times",
               irq_seen[0], irq_seen[1], irq_seen[2], irq_seen[3], irq_seen[4], irq_seen[5], irq_seen[6],
               irq_seen[7]);
    end
    $display("top: ingest stalled for %0d cycles", ingest_stall_cycles);
    $display("top: %0d of %0d records with DUAL set, %0d with REF_OUTSIDE set", dual_records, records_seen,
             ref_outside_records);
    $display("top: %0d write responses, each with PRDATA zero", write_responses);

    // Check that every context write-back was seen
    if (ctx_writes_expected != 0) begin
      if (u_ctx_monitor.seen != ctx_writes_expected || u_ctx_monitor.got_groups != '0) begin
        $display("TEST FAILED top %s: %0d of %0d context write-backs seen", vec_dir,
                 u_ctx_monitor.seen, ctx_writes_expected);
        $fatal(1);
      end
      $display("top: %0d context write-backs equal the sequential merge", u_ctx_monitor.seen);
    end

    // Check the counters of the last reset segment against the records seen
    if (check_counters) check_final_counters();
    if (event_fd != 0) $fclose(event_fd);

    // Check the solve interval over the sustained window
    if (max_solve_interval != 0) begin
      if (solves_seen < 2) begin
        $display("TEST FAILED top %s: %0d solves, too few to time", vec_dir, solves_seen);
        $fatal(1);
      end
      $display("top: solve interval %0d cycles mean over %0d solves (cycles %0d to %0d), limit %0d",
               (last_solve_cycle - first_solve_cycle) / longint'(solves_seen - 1), solves_seen,
               first_solve_cycle, last_solve_cycle, max_solve_interval);
      $display("top: longest gap between solve records %0d cycles", solve_gap_max);
      if (last_solve_cycle - first_solve_cycle > max_solve_interval * longint'(solves_seen - 1)) begin
        $display("TEST FAILED top %s: solve interval above %0d cycles", vec_dir,
                 max_solve_interval);
        $fatal(1);
      end
    end
    if (tready_between_edges != 0) begin
      $display("TEST FAILED top %s: s_axis_tready changed between clock edges %0d times", vec_dir,
               tready_between_edges);
      $fatal(1);
    end
    $display("TEST PASSED top %s", vec_dir);
    $finish;
  end

endmodule
