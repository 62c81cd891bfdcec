// Valid/ready stream checker

module sdw_stream_chk #(
    parameter int unsigned W = 8
) (
    input logic         clk,
    input logic         rst_n,
    input logic         abort,
    input logic         valid,
    input logic         ready,
    input logic [W-1:0] payload
);

  // Check control for X after reset
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(valid))
  else $error("stream valid is X");

  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(ready))
  else $error("stream ready is X");

  a_payload_known :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> !$isunknown(payload))
  else $error("stream payload is X while valid");

  // Hold valid and payload until accepted, except across an abort
  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready && !abort |=> valid)
  else $error("stream valid dropped before ready");

  a_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready && !abort |=> $stable(
      payload
  ))
  else $error("stream payload changed while held");

endmodule
