// Flop FIFO checker

module sdw_fifo_chk #(
    parameter  int unsigned DEPTH  = 4,
    parameter  int unsigned DATA_W = 8,
    localparam int unsigned PTR_W  = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned CNT_W  = $clog2(DEPTH + 1)
) (
    input logic              clk,
    input logic              rst_n,
    input logic              clr,
    input logic              in_valid,
    input logic              in_ready,
    input logic [DATA_W-1:0] in_data,
    input logic              out_valid,
    input logic              out_ready,
    input logic [DATA_W-1:0] out_data,
    input logic [ CNT_W-1:0] count,
    input logic [ PTR_W-1:0] wr_ptr_q,
    input logic [ PTR_W-1:0] rd_ptr_q
);

  logic push;
  logic pop;
  logic [PTR_W:0] ptr_wrap;
  logic [PTR_W:0] ptr_gap;
  logic released;

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;
  assign ptr_wrap = (wr_ptr_q < rd_ptr_q) ? (PTR_W + 1)'(DEPTH) : '0;
  assign ptr_gap = {1'b0, wr_ptr_q} + ptr_wrap - {1'b0, rd_ptr_q};

  // Refuse pushes in reset and at the edge that leaves it
  sdw_ready_reset_chk u_ready_reset_chk (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_ready(in_ready),
      .released(released)
  );

  // Check handshakes for X
  a_ctrl_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {in_valid, in_ready, out_valid, out_ready, clr}
  ))
  else $error("fifo control is X");

  a_push_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !$isunknown(in_data))
  else $error("fifo push of X data");

  // Refuse pushes when full and pops when empty
  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) (count == CNT_W'(DEPTH)) |-> !in_ready)
  else $error("fifo ready while full");

  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) (count == '0) |-> !out_valid)
  else $error("fifo valid while empty");

  a_ready_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) released |-> in_ready == (count != CNT_W'(DEPTH)))
  else $error("fifo ready disagrees with its count");

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= CNT_W'(DEPTH))
  else $error("fifo count beyond depth");

  // Keep count consistent with pushes, pops and pointers
  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) !clr |=> count == $past(
      count
  ) + CNT_W'($past(
      push
  )) - CNT_W'($past(
      pop
  )))
  else $error("fifo count does not follow push and pop");

  a_count_clear :
  assert property (@(posedge clk) disable iff (!rst_n) clr |=> count == '0)
  else $error("fifo count not cleared");

  a_ptr_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      (count == CNT_W'(DEPTH)) ? (ptr_gap == '0) : (ptr_gap == (PTR_W + 1)'(count)))
  else $error("fifo pointers disagree with count");

  // Hold the head until popped
  a_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready && !clr |=> out_valid && $stable(
      out_data
  ))
  else $error("fifo head changed while not popped");

endmodule

bind sdw_fifo sdw_fifo_chk #(
    .DEPTH (DEPTH),
    .DATA_W($bits(T))
) u_sdw_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .clr      (clr),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count),
    .wr_ptr_q (wr_ptr_q),
    .rd_ptr_q (rd_ptr_q)
);
