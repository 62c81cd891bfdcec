// Calibration beat pairing

module sdw_cfg_gather_prop
  import sdw_pkg::*;
#(
    parameter int unsigned BEAT_IDX_W = $clog2(IMG_DUAL_BEATS)
) (
    input logic                  clk,
    input logic                  beat_valid,
    input logic [BEAT_IDX_W-1:0] beat_index,
    input logic [AXI_DATA_W-1:0] beat_data,
    input logic                  cal_write,
    input logic [AXI_DATA_W-1:0] gather_q
);

  logic [AXI_DATA_W-1:0] last_data_q;
  logic [BEAT_IDX_W-1:0] last_index_q;

  // Keep the beat before the current one
  always_ff @(posedge clk) begin
    if (beat_valid) begin
      last_data_q  <= beat_data;
      last_index_q <= beat_index;
    end
  end

  // Every calibration word is written with the beat right before it as its low half
  always @* if (cal_write) assert (last_index_q == beat_index - 1'b1);
  always @* if (cal_write) assert (gather_q == last_data_q);

endmodule

bind sdw_cfg_tab sdw_cfg_gather_prop u_gather_prop (
    .clk       (clk),
    .beat_valid(beat_valid),
    .beat_index(beat_index),
    .beat_data (beat_data),
    .cal_write (cal_write),
    .gather_q  (gather_q)
);
