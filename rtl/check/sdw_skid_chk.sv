// Skid buffer checker

module sdw_skid_chk (
    input logic clk,
    input logic rst_n,
    input logic in_ready,
    input logic main_valid_q,
    input logic spare_valid_q
);

  logic released_q;
  logic started_q;

  // Skip the first edge of the simulation
  // A reset that is low from time zero has no falling edge, so in simulation the flops take it
  // only at the first clock edge and are random until then.
  initial started_q = 1'b0;

  always @(posedge clk) begin
    started_q <= 1'b1;
  end

  // Mark the edges after the first one out of reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      released_q <= 1'b0;
    end else begin
      released_q <= 1'b1;
    end
  end

  // Refuse input in reset and at the edge that leaves it
  a_ready_low_in_reset :
  assert property (@(posedge clk) started_q && !rst_n |-> !in_ready)
  else $error("skid ready while in reset");

  a_ready_low_at_release :
  assert property (@(posedge clk) started_q && !released_q |-> !in_ready)
  else $error("skid ready at the edge that leaves reset");

  // Take input exactly while the spare register is free
  a_ready_spare :
  assert property (@(posedge clk) disable iff (!rst_n) released_q |-> in_ready == !spare_valid_q)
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
