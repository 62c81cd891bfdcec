// Table store abstraction for the control proofs

// The control properties never read table contents, so the flop tables and the
// calibration macros are replaced by constant outputs to keep the state small.
// Only the DUAL bit of each bank is kept, because the job table captures it.
module sdw_cfg_tab
  import sdw_pkg::*;
#(
    localparam int unsigned BEAT_IDX_W = $clog2(IMG_DUAL_BEATS)
) (
    input logic clk,
    input logic rst_n,

    input logic                  beat_valid,
    input logic                  beat_bank,
    input logic [BEAT_IDX_W-1:0] beat_index,
    input logic [AXI_DATA_W-1:0] beat_data,

    output sdw_bank_tab_t  [N_BANKS-1:0] cfg_all_tab,
    output sdw_bank_dual_t [N_BANKS-1:0] cfg_all_dual,

    input  logic          drift_cfg_cal_valid,
    input  sdw_cal_req_t  drift_cfg_cal_req,
    output sdw_cal_coef_t cfg_drift_cal_coef
);

  logic [N_BANKS-1:0] dual_q;

  // Take DUAL from the control word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dual_q <= '0;
    end else begin
      for (int b = 0; b < N_BANKS; b++) begin
        if (beat_valid && beat_bank == 1'(b) && beat_index == '0) begin
          dual_q[b] <= beat_data[IMG_DUAL_BIT];
        end
      end
    end
  end

  always_comb begin
    for (int b = 0; b < N_BANKS; b++) begin
      cfg_all_dual[b].dual = dual_q[b];
      cfg_all_dual[b].pol  = '0;
    end
  end

  assign cfg_all_tab = '0;
  assign cfg_drift_cal_coef = '0;

  logic unused_inputs;
  assign unused_inputs = ^{drift_cfg_cal_valid, drift_cfg_cal_req};

endmodule
