// AXI4 memory model with random latency and backpressure

`timescale 1ns / 1ps

module sdw_tb_axi_mem
  import sdw_pkg::*;
#(
    parameter int unsigned MAX_LATENCY = 24
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [31:0]           seed,
    input  logic [7:0]            ready_percent,
    // Write address
    input  logic [  AXI_ID_W-1:0] awid,
    input  logic [AXI_ADDR_W-1:0] awaddr,
    input  logic [ AXI_LEN_W-1:0] awlen,
    input  logic [           2:0] awsize,
    input  logic [           1:0] awburst,
    input  logic                  awvalid,
    output logic                  awready,
    // Write data
    input  logic [AXI_DATA_W-1:0] wdata,
    input  logic [           7:0] wstrb,
    input  logic                  wlast,
    input  logic                  wvalid,
    output logic                  wready,
    // Write response
    output logic [  AXI_ID_W-1:0] bid,
    output logic [           1:0] bresp,
    output logic                  bvalid,
    input  logic                  bready,
    // Read address
    input  logic [  AXI_ID_W-1:0] arid,
    input  logic [AXI_ADDR_W-1:0] araddr,
    input  logic [ AXI_LEN_W-1:0] arlen,
    input  logic [           2:0] arsize,
    input  logic [           1:0] arburst,
    input  logic                  arvalid,
    output logic                  arready,
    // Read data
    output logic [  AXI_ID_W-1:0] rid,
    output logic [AXI_DATA_W-1:0] rdata,
    output logic [           1:0] rresp,
    output logic                  rlast,
    output logic                  rvalid,
    input  logic                  rready
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] BURST_INCR = 2'b01;

  typedef struct {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    int unsigned           beats;
  } burst_t;

  logic [AXI_DATA_W-1:0] mem[logic [AXI_ADDR_W-1:0]];
  burst_t                aw_queue[$];
  burst_t                ar_queue[$];
  int unsigned           write_rng;
  int unsigned           read_rng;

  // Completed write bursts, read by the record checker
  logic [AXI_ADDR_W-1:0] done_addr[$];
  logic [AXI_DATA_W-1:0] done_data[$];
  longint unsigned       done_time[$];
  int unsigned           write_errors_to_inject;
  int unsigned           read_errors_to_inject;
  int unsigned           read_bursts_to_skip;
  // Read beat, counted from the last clear, that is answered with SLVERR (-1 for none)
  longint                read_error_beat = -1;
  longint                read_beats_taken = 0;
  longint unsigned       cycle = 0;
  logic [AXI_ADDR_W-1:0] pending_addr;

  // Error responses given, and the burst they refused, which the retry must repeat
  longint unsigned       error_time[$];
  logic                  retry_pending = 1'b0;
  logic [AXI_ADDR_W-1:0] retry_addr;
  logic [AXI_DATA_W-1:0] retry_data[$];

  // A stray B and R offered in the first cycles after the block's reset, as
  // from a subordinate that drops its transfers a few cycles late
  localparam int unsigned STRAY_CYCLES = 3;
  logic                  stray_armed = 1'b0;
  int unsigned           stray_b_start = 0;
  int unsigned           stray_b_left = 0;
  int unsigned           stray_r_start = 0;
  int unsigned           stray_r_left = 0;

  // Draw from one channel's own state, because the two channel processes
  // run in an order of the simulator's choosing at each edge
  function automatic int unsigned write_random();
    write_rng = write_rng * 32'd1664525 + 32'd1013904223;
    return write_rng >> 8;
  endfunction

  function automatic int unsigned read_random();
    read_rng = read_rng * 32'd1664525 + 32'd1013904223;
    return read_rng >> 8;
  endfunction

  // Preload from a file of address and data pairs
  task automatic load(input string file_name);
    int fd;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_DATA_W-1:0] data;
    fd = $fopen(file_name, "r");
    if (fd == 0) $fatal(1, "TEST FAILED top: cannot open %s", file_name);
    while ($fscanf(fd, "%h %h", addr, data) == 2) mem[addr] = data;
    $fclose(fd);
  endtask

  function automatic logic [AXI_DATA_W-1:0] peek(input logic [AXI_ADDR_W-1:0] addr);
    return mem.exists(addr) ? mem[addr] : '0;
  endfunction

  initial begin
    write_rng = 32'h1;
    read_rng  = 32'h1;
    write_errors_to_inject = 0;
    read_errors_to_inject = 0;
    read_bursts_to_skip = 0;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Write channel
  burst_t          w_burst;
  logic            w_active;
  int unsigned     w_beat;
  logic            w_error;
  int unsigned     b_wait;
  logic            b_pending;
  logic [AXI_DATA_W-1:0] w_collect[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      bid     <= '0;
      bresp   <= RESP_OKAY;
      w_active = 1'b0;
      b_pending = 1'b0;
      retry_pending = 1'b0;
      aw_queue.delete();
      write_rng = seed | 32'h1;
      stray_b_start = stray_armed ? 2 : 0;
      stray_b_left = 0;
    end else if (stray_b_start != 0 || stray_b_left != 0) begin
      if (stray_b_start != 0) begin
        stray_b_start--;
        if (stray_b_start == 0) begin
          bvalid <= 1'b1;
          bid    <= 4'd1;
          bresp  <= RESP_OKAY;
          stray_b_left = STRAY_CYCLES;
        end
      end else begin
        if (bready) $fatal(1, "TEST FAILED top: a stray write response was accepted after reset");
        stray_b_left--;
        if (stray_b_left == 0) begin
          bvalid <= 1'b0;
          stray_armed = 1'b0;
        end
      end
      awready <= 1'b0;
      wready  <= 1'b0;
    end else begin
      if (awvalid && awready) begin
        if (awburst != BURST_INCR) $fatal(1, "TEST FAILED top: write burst type %0d", awburst);
        if (awsize != 3'd3) $fatal(1, "TEST FAILED top: write size %0d", awsize);
        if ((awaddr & 'hFFF) + (awlen + 1) * 8 > 'h1000)
          $fatal(1, "TEST FAILED top: write burst crosses 4 KB at %h", awaddr);
        aw_queue.push_back('{awid, awaddr, awlen + 1});
      end
      awready <= (write_random() % 100) < ready_percent;

      if (!w_active && aw_queue.size() != 0 && !bvalid && !b_pending) begin
        w_burst = aw_queue.pop_front();
        w_active = 1'b1;
        w_beat = 0;
        w_collect.delete();
      end
      if (wvalid && wready) begin
        if (!w_active) $fatal(1, "TEST FAILED top: write data before its address");
        for (int b = 0; b < 8; b++) begin
          if (wstrb[b]) begin
            logic [AXI_ADDR_W-1:0] a;
            logic [AXI_DATA_W-1:0] old;
            a = w_burst.addr + AXI_ADDR_W'(8 * w_beat);
            old = peek(a);
            old[8*b+:8] = wdata[8*b+:8];
            mem[a] = old;
          end
        end
        w_collect.push_back(wdata);
        if (wlast != (w_beat + 1 == w_burst.beats))
          $fatal(1, "TEST FAILED top: wlast on beat %0d of %0d", w_beat, w_burst.beats);
        w_beat++;
        if (w_beat == w_burst.beats) begin
          w_active = 1'b0;
          w_error = write_errors_to_inject != 0;
          if (w_error) write_errors_to_inject--;
          b_wait = write_random() % MAX_LATENCY;
          b_pending = 1'b1;
          pending_addr = w_burst.addr;
        end
      end
      wready <= w_active && (write_random() % 100) < ready_percent;
      // Answer after a random latency
      if (b_pending && !bvalid) begin
        if (b_wait != 0) begin
          b_wait--;
        end else begin
          bid       <= w_burst.id;
          bresp     <= w_error ? RESP_SLVERR : RESP_OKAY;
          bvalid    <= 1'b1;
          b_pending = 1'b0;
        end
      end

      // Hand the burst to the checker at an OKAY response. Keep a refused
      // burst instead, because the writer must send the same record to the
      // same slot again.
      if (bvalid && bready && bresp != RESP_OKAY) begin
        bvalid <= 1'b0;
        error_time.push_back(cycle);
        retry_pending = 1'b1;
        retry_addr = pending_addr;
        retry_data = w_collect;
      end else if (bvalid && bready) begin
        bvalid <= 1'b0;
        if (retry_pending) begin
          if (pending_addr != retry_addr || w_collect != retry_data)
            $fatal(1, "TEST FAILED top: the burst after an error response went to %h with other data, not %h",
                   pending_addr, retry_addr);
          retry_pending = 1'b0;
        end
        foreach (w_collect[i]) done_data.push_back(w_collect[i]);
        done_addr.push_back(pending_addr);
        done_time.push_back(cycle);
      end
    end
  end

  // Read channel
  burst_t      r_burst;
  logic        r_active;
  int unsigned r_beat;
  int unsigned r_wait;
  logic        r_error;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arready <= 1'b0;
      rvalid  <= 1'b0;
      rlast   <= 1'b0;
      rid     <= '0;
      rdata   <= '0;
      rresp   <= RESP_OKAY;
      r_active = 1'b0;
      ar_queue.delete();
      read_rng = (seed ^ 32'h9E37_79B9) | 32'h1;
      stray_r_start = stray_armed ? 2 : 0;
      stray_r_left = 0;
    end else if (stray_r_start != 0 || stray_r_left != 0) begin
      if (stray_r_start != 0) begin
        stray_r_start--;
        if (stray_r_start == 0) begin
          rvalid <= 1'b1;
          rid    <= '0;
          rdata  <= 64'hDEAD_BEEF_DEAD_BEEF;
          rresp  <= RESP_OKAY;
          rlast  <= 1'b1;
          stray_r_left = STRAY_CYCLES;
        end
      end else begin
        if (rready) $fatal(1, "TEST FAILED top: a stray read response was accepted after reset");
        stray_r_left--;
        if (stray_r_left == 0) begin
          rvalid <= 1'b0;
          rlast  <= 1'b0;
        end
      end
      arready <= 1'b0;
    end else begin
      if (arvalid && arready) begin
        if (arburst != BURST_INCR) $fatal(1, "TEST FAILED top: read burst type %0d", arburst);
        if (arsize != 3'd3) $fatal(1, "TEST FAILED top: read size %0d", arsize);
        if (arlen > 15) $fatal(1, "TEST FAILED top: read burst of %0d beats", arlen + 1);
        if ((araddr & 'hFFF) + (arlen + 1) * 8 > 'h1000)
          $fatal(1, "TEST FAILED top: read burst crosses 4 KB at %h", araddr);
        ar_queue.push_back('{arid, araddr, arlen + 1});
      end
      arready <= (read_random() % 100) < ready_percent;

      if (rvalid && rready) begin
        if (read_error_beat >= 0 && read_beats_taken == read_error_beat) read_error_beat = -1;
        read_beats_taken++;
        r_beat++;
        if (r_beat == r_burst.beats) r_active = 1'b0;
      end
      if (!r_active && ar_queue.size() != 0) begin
        r_burst = ar_queue.pop_front();
        r_active = 1'b1;
        r_beat = 0;
        r_wait = read_random() % MAX_LATENCY;
        r_error = read_errors_to_inject != 0 && read_bursts_to_skip == 0;
        if (r_error) read_errors_to_inject--;
        else if (read_errors_to_inject != 0) read_bursts_to_skip--;
      end
      if (rvalid && !rready) begin
        // Hold the beat until it is taken
      end else if (r_active && r_wait != 0) begin
        r_wait--;
        rvalid <= 1'b0;
      end else if (r_active && (read_random() % 100) < ready_percent) begin
        rvalid <= 1'b1;
        rid    <= r_burst.id;
        rdata  <= peek(r_burst.addr + AXI_ADDR_W'(8 * r_beat));
        rresp  <= (r_error || read_beats_taken == read_error_beat) ? RESP_SLVERR : RESP_OKAY;
        rlast  <= (r_beat + 1 == r_burst.beats);
      end else begin
        rvalid <= 1'b0;
      end
    end
  end

endmodule
