// Table store abstraction for the control proofs

// The control properties never read table contents, so the flop tables and the
// calibration macros are replaced by constant outputs to keep the state small.
module sdw_cfg_tab
  import sdw_pkg::*;
#(
    localparam int unsigned BEAT_IDX_W = $clog2(IMG_BEATS)
) (
    input logic clk,
    input logic rst_n,

    input logic                  beat_valid,
    input logic                  beat_bank,
    input logic [BEAT_IDX_W-1:0] beat_index,
    input logic [AXI_DATA_W-1:0] beat_data,

    output sdw_bank_tab_t [N_BANKS-1:0] cfg_all_tab,

    input  logic          drift_cfg_cal_valid,
    input  sdw_cal_req_t  drift_cfg_cal_req,
    output sdw_cal_coef_t cfg_drift_cal_coef
);

  assign cfg_all_tab = '0;
  assign cfg_drift_cal_coef = '0;

endmodule
