// Two-entry skid buffer, registered both ways

module sdw_skid #(
    parameter type T = logic [7:0]
) (
    input  logic clk,
    input  logic rst_n,
    input  logic clr,
    input  logic in_valid,
    output logic in_ready,
    input  T     in_data,
    output logic out_valid,
    input  logic out_ready,
    output T     out_data
);

  logic main_valid_q;
  logic spare_valid_q;
  logic ready_q;
  T     main_data_q;
  T     spare_data_q;
  logic take;
  logic give;
  logic spare_valid_next;

  assign in_ready         = ready_q;
  assign out_valid        = main_valid_q;
  assign out_data         = main_data_q;
  assign take             = in_valid && in_ready;
  assign give             = main_valid_q && out_ready;
  assign spare_valid_next = (take && main_valid_q && !give) ? 1'b1 : (give ? 1'b0 : spare_valid_q);

  // Track which registers hold data
  // Register the ready from the next spare state, so that it is low in reset and rises only at
  // the first edge after the release.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_valid_q  <= 1'b0;
      spare_valid_q <= 1'b0;
      ready_q       <= 1'b0;
    end else if (clr) begin
      main_valid_q  <= 1'b0;
      spare_valid_q <= 1'b0;
      ready_q       <= 1'b1;
    end else begin
      if (give || !main_valid_q) begin
        main_valid_q <= take || spare_valid_q;
      end
      spare_valid_q <= spare_valid_next;
      ready_q       <= !spare_valid_next;
    end
  end

  // Move payloads, spare first
  always_ff @(posedge clk) begin
    if (give || !main_valid_q) begin
      main_data_q <= spare_valid_q ? spare_data_q : in_data;
    end
    if (take && main_valid_q && !give) begin
      spare_data_q <= in_data;
    end
  end

endmodule
