// Flop FIFO

module sdw_fifo #(
    parameter type T = logic [7:0],
    parameter int unsigned DEPTH = 4,
    localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             clr,
    input  logic             in_valid,
    output logic             in_ready,
    input  T                 in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output T                 out_data,
    output logic [CNT_W-1:0] count
);

  T                 mem_q      [DEPTH];
  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_q;
  logic [CNT_W-1:0] count_q;
  logic [CNT_W-1:0] count_next;
  logic             ready_q;
  logic             push;
  logic             pop;

  assign in_ready   = ready_q;
  assign out_valid  = (count_q != '0);
  assign push       = in_valid && in_ready;
  assign pop        = out_valid && out_ready;
  assign out_data   = mem_q[rd_ptr_q];
  assign count      = count_q;
  assign count_next = (push == pop) ? count_q : (push ? count_q + 1'b1 : count_q - 1'b1);

  // Advance pointers and occupancy
  // Register the ready from the next count, so that it is low in reset and rises only at the
  // first edge after the release.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
      ready_q  <= 1'b0;
    end else if (clr) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
      ready_q  <= 1'b1;
    end else begin
      if (push) begin
        wr_ptr_q <= (wr_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= (rd_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr_q + 1'b1;
      end
      if (push != pop) begin
        count_q <= count_next;
      end
      ready_q <= (count_next != CNT_W'(DEPTH));
    end
  end

  // Store data, no reset needed on the payload
  always_ff @(posedge clk) begin
    if (push) begin
      mem_q[wr_ptr_q] <= in_data;
    end
  end

endmodule
