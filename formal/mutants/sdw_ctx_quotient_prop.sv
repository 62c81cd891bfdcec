// Divider quotient freshness

module sdw_ctx_quotient_prop #(
    parameter int unsigned QUOT_W = 17,
    parameter int unsigned STEP_W = 8
) (
    input logic              clk,
    input logic              rst_n,
    input logic              divide,
    input logic [STEP_W-1:0] step_q
);

  logic [QUOT_W-1:0] fresh_q;

  // Start from reset
  logic started_q = 1'b0;

  always @(posedge clk) started_q <= 1'b1;
  always @* if (!started_q) assume (!rst_n);

  // Mark each quotient bit shifted in since the division started, outside it none
  always_ff @(posedge clk) begin
    if (!divide) begin
      fresh_q <= '0;
    end else begin
      if (step_q == '0) begin
        fresh_q <= '0;
      end else if (step_q <= STEP_W'(QUOT_W)) begin
        fresh_q <= {fresh_q[QUOT_W-2:0], 1'b1};
      end
    end
  end

  // The quotient is read only once every bit of it was shifted in
  always @* if (rst_n && divide && step_q > STEP_W'(QUOT_W)) assert (&fresh_q);

endmodule

bind sdw_ctx_merge sdw_ctx_quotient_prop #(
    .QUOT_W(QUOT_W),
    .STEP_W(STEP_W)
) u_quotient_prop (
    .clk   (clk),
    .rst_n (rst_n),
    .divide(state_q == M_DIVIDE),
    .step_q(step_q)
);
