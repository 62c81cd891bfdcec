// RAM abstraction for the gather proof

// No property reads RAM contents, so the read data is left free.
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

  (* anyseq *) logic [WIDTH-1:0] free_data;

  assign rdata = free_data;

endmodule
