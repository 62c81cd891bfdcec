// Queue head around reset

module sdw_cov_reset_prop (
    input logic clk,
    input logic rst_n,
    input logic head_valid,
    input logic array_busy,
    input logic ok_start
);

  logic released_q;

  // Start from reset
  logic started_q = 1'b0;

  always @(posedge clk) started_q <= 1'b1;
  always @* if (!started_q) assume (!rst_n);

  // Note the first cycle after a reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      released_q <= 1'b0;
    end else begin
      released_q <= 1'b1;
    end
  end

  // The start condition never reads array_busy during reset or in the first cycle after it
  always @* if (!rst_n || !released_q) assert (!head_valid);
  always @* if (!rst_n || !released_q) assert (!ok_start);

endmodule

bind sdw_cov sdw_cov_reset_prop u_reset_prop (
    .clk       (clk),
    .rst_n     (rst_n),
    .head_valid(head_valid),
    .array_busy(array_busy),
    .ok_start  (ok_start)
);
