// Table loader and table store pair

module sdw_cfg_pair
  import sdw_pkg::*;
#(
    localparam int unsigned BEAT_IDX_W = $clog2(IMG_DUAL_BEATS)
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            load_start,
    input  logic           [AXI_ADDR_W-1:0] load_addr,
    output logic                            load_busy,
    output logic                            load_done,
    output logic                            load_fail,
    output logic           [           1:0] load_cause,
    input  logic                            beat_bank,
    output logic                            m_axi_arvalid,
    input  logic                            m_axi_arready,
    output logic           [  AXI_ID_W-1:0] m_axi_arid,
    output logic           [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic           [ AXI_LEN_W-1:0] m_axi_arlen,
    output logic           [           2:0] m_axi_arsize,
    output logic           [           1:0] m_axi_arburst,
    output logic           [           3:0] m_axi_arcache,
    output logic           [           2:0] m_axi_arprot,
    input  logic                            m_axi_rvalid,
    output logic                            m_axi_rready,
    input  logic           [  AXI_ID_W-1:0] m_axi_rid,
    input  logic           [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic           [           1:0] m_axi_rresp,
    input  logic                            m_axi_rlast,
    output sdw_bank_tab_t  [   N_BANKS-1:0] cfg_all_tab,
    output sdw_bank_dual_t [   N_BANKS-1:0] cfg_all_dual,
    input  logic                            drift_cfg_cal_valid,
    input  sdw_cal_req_t                    drift_cfg_cal_req,
    output sdw_cal_coef_t                   cfg_drift_cal_coef
);

  logic                  beat_valid;
  logic [BEAT_IDX_W-1:0] beat_index;
  logic [AXI_DATA_W-1:0] beat_data;

  sdw_cfg_load u_load (
      .clk          (clk),
      .rst_n        (rst_n),
      .load_start   (load_start),
      .load_addr    (load_addr),
      .load_busy    (load_busy),
      .load_done    (load_done),
      .load_fail    (load_fail),
      .load_cause   (load_cause),
      .beat_valid   (beat_valid),
      .beat_index   (beat_index),
      .beat_data    (beat_data),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast)
  );

  sdw_cfg_tab u_tab (
      .clk                (clk),
      .rst_n              (rst_n),
      .beat_valid         (beat_valid),
      .beat_bank          (beat_bank),
      .beat_index         (beat_index),
      .beat_data          (beat_data),
      .cfg_all_tab        (cfg_all_tab),
      .cfg_all_dual       (cfg_all_dual),
      .drift_cfg_cal_valid(drift_cfg_cal_valid),
      .drift_cfg_cal_req  (drift_cfg_cal_req),
      .cfg_drift_cal_coef (cfg_drift_cal_coef)
  );

endmodule
