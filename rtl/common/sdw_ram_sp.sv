// Single-port RAM wrapper

module sdw_ram_sp #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              ce,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

`ifdef SDW_ASAP7
  // Hold the last read word, because a macro's output is not specified after a write or an idle cycle
  logic [WIDTH-1:0] macro_rdata;
  logic [WIDTH-1:0] hold_q;
  logic             read_q;

  always_ff @(posedge clk) begin
    read_q <= ce && !we;
    if (read_q) begin
      hold_q <= macro_rdata;
    end
  end

  // Select the fresh or the held word
  if (DEPTH * WIDTH > 4096) begin : g_hold
    assign rdata = read_q ? macro_rdata : hold_q;
  end

  // Map to the platform macros, every array over 4,096 bits included
  if (DEPTH == 64 && WIDTH == 256) begin : g_64x256
    fakeram7_64x256 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (macro_rdata)
    );
  end else if (DEPTH == 256 && WIDTH == 256) begin : g_256x256
    fakeram7_256x256 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (macro_rdata)
    );
  end else if (DEPTH == 256 && WIDTH == 128) begin : g_256x128
    fakeram_256x128 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (macro_rdata)
    );
  end else if (DEPTH * WIDTH <= 4096) begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];

    // Write or read one word
    always_ff @(posedge clk) begin
      if (ce && we) begin
        mem_q[addr] <= wdata;
      end
      if (ce && !we) begin
        rdata <= mem_q[addr];
      end
    end
  end else begin : g_no_macro
    $error("sdw_ram_sp: no ASAP7 macro for this shape");
  end
`else
  // Simulation model: one-cycle read, read data held until the next read
  logic [WIDTH-1:0] mem_q[DEPTH];

  always_ff @(posedge clk) begin
    if (ce && we) begin
      mem_q[addr] <= wdata;
    end
    if (ce && !we) begin
      rdata <= mem_q[addr];
    end
  end
`endif

endmodule
