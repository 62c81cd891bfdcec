// Registered square of a value

module sdw_search_fold #(
    parameter  int unsigned IN_W   = 19,
    parameter  bit          SIGNED = 1'b1,
    localparam int unsigned OUT_W  = 2 * IN_W
) (
    input  logic             clk,
    input  logic             en,
    input  logic [ IN_W-1:0] value,
    output logic [OUT_W-1:0] square_q
);

  logic [ IN_W-1:0] magnitude;
  logic [OUT_W-1:0] square;

  // Take the magnitude, which is exact in IN_W unsigned bits even for the most negative value
  assign magnitude = (SIGNED && value[IN_W-1]) ? IN_W'(-value) : value;

  // Sum each cross product once at twice its weight. The array is then about half that of a
  // multiply of the value by itself, which synthesis does not fold on its own.
  always_comb begin
    square = '0;
    for (int i = 0; i < IN_W; i++) begin
      square = square + (OUT_W'(magnitude[i]) << (2 * i));
      for (int j = i + 1; j < IN_W; j++) begin
        square = square + (OUT_W'(magnitude[i] & magnitude[j]) << (i + j + 1));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      square_q <= square;
    end
  end

endmodule
