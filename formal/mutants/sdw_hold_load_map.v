// Hold in reset as a clock enable

// An asynchronous load of the register's own output holds it, which a flop whose enable is
// gated by the load models exactly. async2sync would turn the load into a combinational loop.
// Any other asynchronous load is left unmapped, and the proof then fails on it.
(* techmap_celltype = "$aldff" *)
module sdw_hold_load_map #(
    parameter WIDTH = 1,
    parameter CLK_POLARITY = 1'b1,
    parameter ALOAD_POLARITY = 1'b1,
    parameter _TECHMAP_CONNMAP_AD_ = 0,
    parameter _TECHMAP_CONNMAP_Q_ = 0
) (
    input              CLK,
    input              ALOAD,
    input  [WIDTH-1:0] AD,
    input  [WIDTH-1:0] D,
    output [WIDTH-1:0] Q
);

  wire _TECHMAP_FAIL_ = _TECHMAP_CONNMAP_AD_ != _TECHMAP_CONNMAP_Q_;

  $dffe #(
      .WIDTH       (WIDTH),
      .CLK_POLARITY(CLK_POLARITY),
      .EN_POLARITY (!ALOAD_POLARITY)
  ) _TECHMAP_REPLACE_ (
      .CLK(CLK),
      .EN (ALOAD),
      .D  (D),
      .Q  (Q)
  );

endmodule

// The same with a clock enable of its own
(* techmap_celltype = "$aldffe" *)
module sdw_hold_load_enable_map #(
    parameter WIDTH = 1,
    parameter CLK_POLARITY = 1'b1,
    parameter EN_POLARITY = 1'b1,
    parameter ALOAD_POLARITY = 1'b1,
    parameter _TECHMAP_CONNMAP_AD_ = 0,
    parameter _TECHMAP_CONNMAP_Q_ = 0
) (
    input              CLK,
    input              EN,
    input              ALOAD,
    input  [WIDTH-1:0] AD,
    input  [WIDTH-1:0] D,
    output [WIDTH-1:0] Q
);

  wire _TECHMAP_FAIL_ = _TECHMAP_CONNMAP_AD_ != _TECHMAP_CONNMAP_Q_;

  $dffe #(
      .WIDTH       (WIDTH),
      .CLK_POLARITY(CLK_POLARITY),
      .EN_POLARITY (1'b1)
  ) _TECHMAP_REPLACE_ (
      .CLK(CLK),
      .EN ((EN == EN_POLARITY) && (ALOAD != ALOAD_POLARITY)),
      .D  (D),
      .Q  (Q)
  );

endmodule
