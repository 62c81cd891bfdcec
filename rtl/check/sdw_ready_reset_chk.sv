// Input ready in reset

module sdw_ready_reset_chk (
    input  logic clk,
    input  logic rst_n,
    input  logic in_ready,
    output logic released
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

  assign released = released_q;

  // Refuse input in reset and at the edge that leaves it
  a_ready_low_in_reset :
  assert property (@(posedge clk) started_q && !rst_n |-> !in_ready)
  else $error("%m: ready while in reset");

  a_ready_low_at_release :
  assert property (@(posedge clk) started_q && !released_q |-> !in_ready)
  else $error("%m: ready at the edge that leaves reset");

endmodule
