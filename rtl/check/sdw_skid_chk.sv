// Skid buffer checker

module sdw_skid_chk (
    input logic clk,
    input logic rst_n,
    input logic in_ready,
    input logic main_valid_q,
    input logic spare_valid_q
);

  logic released;

  // Refuse input in reset and at the edge that leaves it
  sdw_ready_reset_chk u_ready_reset_chk (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_ready(in_ready),
      .released(released)
  );

  // Take input exactly while the spare register is free
  a_ready_spare :
  assert property (@(posedge clk) disable iff (!rst_n) released |-> in_ready == !spare_valid_q)
  else $error("skid ready disagrees with the spare register");

  a_spare_behind_main :
  assert property (@(posedge clk) disable iff (!rst_n) spare_valid_q |-> main_valid_q)
  else $error("skid spare register full with the main register empty");

endmodule

bind sdw_skid sdw_skid_chk u_sdw_skid_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .in_ready     (in_ready),
    .main_valid_q (main_valid_q),
    .spare_valid_q(spare_valid_q)
);
