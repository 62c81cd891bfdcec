// Sundowner-AOA top level

module sdw_top
  import sdw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic               s_axis_tvalid,
    output logic               s_axis_tready,
    input  logic [TDATA_W-1:0] s_axis_tdata,
    input  logic [TUSER_W-1:0] s_axis_tuser,
    input  logic               s_axis_tlast,

    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [  APB_ADDR_W-1:0] paddr,
    input  logic [  APB_DATA_W-1:0] pwdata,
    input  logic [APB_DATA_W/8-1:0] pstrb,
    input  logic [             2:0] pprot,
    output logic                    pready,
    output logic [  APB_DATA_W-1:0] prdata,
    output logic                    pslverr,

    output logic                    m_axi_awvalid,
    input  logic                    m_axi_awready,
    output logic [    AXI_ID_W-1:0] m_axi_awid,
    output logic [  AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [   AXI_LEN_W-1:0] m_axi_awlen,
    output logic [             2:0] m_axi_awsize,
    output logic [             1:0] m_axi_awburst,
    output logic [             3:0] m_axi_awcache,
    output logic [             2:0] m_axi_awprot,
    output logic                    m_axi_wvalid,
    input  logic                    m_axi_wready,
    output logic [  AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_DATA_W/8-1:0] m_axi_wstrb,
    output logic                    m_axi_wlast,
    input  logic                    m_axi_bvalid,
    output logic                    m_axi_bready,
    input  logic [    AXI_ID_W-1:0] m_axi_bid,
    input  logic [             1:0] m_axi_bresp,
    output logic                    m_axi_arvalid,
    input  logic                    m_axi_arready,
    output logic [    AXI_ID_W-1:0] m_axi_arid,
    output logic [  AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [   AXI_LEN_W-1:0] m_axi_arlen,
    output logic [             2:0] m_axi_arsize,
    output logic [             1:0] m_axi_arburst,
    output logic [             3:0] m_axi_arcache,
    output logic [             2:0] m_axi_arprot,
    input  logic                    m_axi_rvalid,
    output logic                    m_axi_rready,
    input  logic [    AXI_ID_W-1:0] m_axi_rid,
    input  logic [  AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [             1:0] m_axi_rresp,
    input  logic                    m_axi_rlast,

    output logic irq
);

  // Reset
  logic                              rst_sync_n;

  // Job table
  logic                              ingest_sched_alloc_req;
  logic                              sched_ingest_alloc_gnt;
  logic            [      JOB_W-1:0] sched_ingest_alloc_slot;
  logic            [      SEQ_W-1:0] sched_ingest_alloc_seq;
  logic                              sched_ingest_alloc_bank;
  logic                              ingest_sched_hdr_valid;
  sdw_hdr_evt_t                      ingest_sched_hdr;
  logic                              ingest_sched_close_valid;
  logic            [      JOB_W-1:0] ingest_sched_close_slot;
  logic                              drift_sched_evt_valid;
  sdw_drift_evt_t                    drift_sched_evt;
  logic                              cov_sched_end_valid;
  sdw_end_evt_t                      cov_sched_end;
  logic                              ctx_sched_evt_valid;
  sdw_ctx_evt_t                      ctx_sched_evt;
  sdw_job_desc_t   [     N_JOBS-1:0] sched_all_desc;
  logic                              sched_wr_head_valid;
  logic            [      JOB_W-1:0] sched_wr_head_slot;
  sdw_job_desc_t                     sched_wr_head_desc;
  sdw_job_stat_t                     sched_wr_head_stat;
  logic                              wr_sched_issue;
  logic                              wr_sched_retire;
  logic                              sched_all_abort;

  // Configuration
  sdw_ctrl_t                         cfg_sched_ctrl;
  sdw_sched_stat_t                   sched_cfg_stat;
  sdw_bank_tab_t   [    N_BANKS-1:0] cfg_all_tab;
  sdw_bank_dual_t  [    N_BANKS-1:0] cfg_all_dual;
  logic                              drift_cfg_cal_valid;
  sdw_cal_req_t                      drift_cfg_cal_req;
  sdw_cal_coef_t                     cfg_drift_cal_coef;
  logic                              cfg_ctx_epoch_wrap;
  logic                              cfg_ctx_epoch_zero;
  sdw_ring_cfg_t                     cfg_wr_ring;
  sdw_ring_stat_t                    wr_cfg_stat;
  logic                              cfg_wr_clear_err;
  logic                              wr_cfg_drop;

  // Datapath streams
  logic                              ingest_drift_valid;
  logic                              drift_ingest_ready;
  sdw_ing_smp_t                      ingest_drift_smp;
  logic                              drift_cov_valid;
  logic                              cov_drift_ready;
  sdw_cal_smp_t                      drift_cov_smp;
  logic                              cov_rvt_valid;
  logic                              rvt_cov_ready;
  sdw_cov_beat_t                     cov_rvt_beat;
  logic                              rvt_ctx_valid;
  logic                              ctx_rvt_ready;
  sdw_mat_beat_t                     rvt_ctx_beat;
  logic                              ctx_jac_valid;
  logic                              jac_ctx_ready;
  sdw_jac_in_t                       ctx_jac_beat;
  logic                              jac_order_valid;
  logic                              order_jac_ready;
  sdw_eig_beat_t                     jac_order_beat;
  logic                              order_search_valid;
  logic                              search_order_ready;
  sdw_subspace_t                     order_search_sub;

  // Steering link
  logic                              search_steer_load;
  sdw_steer_job_t                    search_steer_job;
  logic                              search_steer_clear;
  logic            [STEER_LANES-1:0] search_steer_valid;
  sdw_steer_req_t  [STEER_LANES-1:0] search_steer_req;
  logic            [STEER_LANES-1:0] steer_search_valid;
  sdw_steer_vec_t  [STEER_LANES-1:0] steer_search_vec;

  // Synchronize the reset release
  sdw_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_in_n (rst_n),
      .rst_out_n(rst_sync_n)
  );

  // Parse packets and open jobs
  sdw_ingest u_ingest (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .sched_all_abort         (sched_all_abort),
      .s_axis_tvalid           (s_axis_tvalid),
      .s_axis_tready           (s_axis_tready),
      .s_axis_tdata            (s_axis_tdata),
      .s_axis_tuser            (s_axis_tuser),
      .s_axis_tlast            (s_axis_tlast),
      .ingest_sched_alloc_req  (ingest_sched_alloc_req),
      .sched_ingest_alloc_gnt  (sched_ingest_alloc_gnt),
      .sched_ingest_alloc_slot (sched_ingest_alloc_slot),
      .sched_ingest_alloc_seq  (sched_ingest_alloc_seq),
      .sched_ingest_alloc_bank (sched_ingest_alloc_bank),
      .ingest_sched_hdr_valid  (ingest_sched_hdr_valid),
      .ingest_sched_hdr        (ingest_sched_hdr),
      .ingest_sched_close_valid(ingest_sched_close_valid),
      .ingest_sched_close_slot (ingest_sched_close_slot),
      .cfg_all_tab             (cfg_all_tab),
      .cfg_all_dual            (cfg_all_dual),
      .ingest_drift_valid      (ingest_drift_valid),
      .drift_ingest_ready      (drift_ingest_ready),
      .ingest_drift_smp        (ingest_drift_smp)
  );

  // Remove the carrier offset and calibrate
  sdw_drift u_drift (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .sched_all_abort      (sched_all_abort),
      .ingest_drift_valid   (ingest_drift_valid),
      .drift_ingest_ready   (drift_ingest_ready),
      .ingest_drift_smp     (ingest_drift_smp),
      .sched_all_desc       (sched_all_desc),
      .cfg_all_dual         (cfg_all_dual),
      .drift_cfg_cal_valid  (drift_cfg_cal_valid),
      .drift_cfg_cal_req    (drift_cfg_cal_req),
      .cfg_drift_cal_coef   (cfg_drift_cal_coef),
      .drift_sched_evt_valid(drift_sched_evt_valid),
      .drift_sched_evt      (drift_sched_evt),
      .drift_cov_valid      (drift_cov_valid),
      .cov_drift_ready      (cov_drift_ready),
      .drift_cov_smp        (drift_cov_smp)
  );

  // Accumulate the covariance
  sdw_cov u_cov (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .sched_all_abort    (sched_all_abort),
      .drift_cov_valid    (drift_cov_valid),
      .cov_drift_ready    (cov_drift_ready),
      .drift_cov_smp      (drift_cov_smp),
      .cov_rvt_valid      (cov_rvt_valid),
      .rvt_cov_ready      (rvt_cov_ready),
      .cov_rvt_beat       (cov_rvt_beat),
      .cov_sched_end_valid(cov_sched_end_valid),
      .cov_sched_end      (cov_sched_end)
  );

  // Transform to a real matrix
  sdw_rvt u_rvt (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .sched_all_abort(sched_all_abort),
      .sched_all_desc (sched_all_desc),
      .cfg_all_tab    (cfg_all_tab),
      .cov_rvt_valid  (cov_rvt_valid),
      .rvt_cov_ready  (rvt_cov_ready),
      .cov_rvt_beat   (cov_rvt_beat),
      .rvt_ctx_valid  (rvt_ctx_valid),
      .ctx_rvt_ready  (ctx_rvt_ready),
      .rvt_ctx_beat   (rvt_ctx_beat)
  );

  // Merge into the tag context
  sdw_ctx u_ctx (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .sched_all_abort    (sched_all_abort),
      .rvt_ctx_valid      (rvt_ctx_valid),
      .ctx_rvt_ready      (ctx_rvt_ready),
      .rvt_ctx_beat       (rvt_ctx_beat),
      .sched_all_desc     (sched_all_desc),
      .cfg_all_tab        (cfg_all_tab),
      .cfg_ctx_epoch_wrap (cfg_ctx_epoch_wrap),
      .cfg_ctx_epoch_zero (cfg_ctx_epoch_zero),
      .ctx_jac_valid      (ctx_jac_valid),
      .jac_ctx_ready      (jac_ctx_ready),
      .ctx_jac_beat       (ctx_jac_beat),
      .ctx_sched_evt_valid(ctx_sched_evt_valid),
      .ctx_sched_evt      (ctx_sched_evt)
  );

  // Decompose with the Jacobi array
  sdw_jac u_jac (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .sched_all_abort(sched_all_abort),
      .ctx_jac_valid  (ctx_jac_valid),
      .jac_ctx_ready  (jac_ctx_ready),
      .ctx_jac_beat   (ctx_jac_beat),
      .sched_all_desc (sched_all_desc),
      .cfg_all_tab    (cfg_all_tab),
      .jac_order_valid(jac_order_valid),
      .order_jac_ready(order_jac_ready),
      .jac_order_beat (jac_order_beat)
  );

  // Sort and count sources
  sdw_order u_order (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .sched_all_abort   (sched_all_abort),
      .jac_order_valid   (jac_order_valid),
      .order_jac_ready   (order_jac_ready),
      .jac_order_beat    (jac_order_beat),
      .sched_all_desc    (sched_all_desc),
      .order_search_valid(order_search_valid),
      .search_order_ready(search_order_ready),
      .order_search_sub  (order_search_sub)
  );

  // Form steering vectors
  sdw_steer u_steer (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .sched_all_desc    (sched_all_desc),
      .cfg_all_tab       (cfg_all_tab),
      .search_steer_load (search_steer_load),
      .search_steer_job  (search_steer_job),
      .search_steer_clear(search_steer_clear),
      .search_steer_valid(search_steer_valid),
      .search_steer_req  (search_steer_req),
      .steer_search_valid(steer_search_valid),
      .steer_search_vec  (steer_search_vec)
  );

  // Track links
  logic                           search_track_valid;
  logic                           track_search_ready;
  sdw_result_t                    search_track_result;
  logic                           track_wr_valid;
  logic                           wr_track_ready;
  sdw_track_result_t              track_wr_result;
  sdw_track_job_t    [N_JOBS-1:0] sched_track_job;
  sdw_track_clear_t               sched_track_clear;
  logic                           cfg_track_epoch_wrap;

  // Search the spectrum
  sdw_search u_search (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .sched_all_abort   (sched_all_abort),
      .order_search_valid(order_search_valid),
      .search_order_ready(search_order_ready),
      .order_search_sub  (order_search_sub),
      .sched_all_desc    (sched_all_desc),
      .cfg_all_tab       (cfg_all_tab),
      .search_steer_load (search_steer_load),
      .search_steer_job  (search_steer_job),
      .search_steer_clear(search_steer_clear),
      .search_steer_valid(search_steer_valid),
      .search_steer_req  (search_steer_req),
      .steer_search_valid(steer_search_valid),
      .steer_search_vec  (steer_search_vec),
      .search_wr_valid   (search_track_valid),
      .wr_search_ready   (track_search_ready),
      .search_wr_result  (search_track_result)
  );

  // Update the per-tag tracks
  sdw_track u_track (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .sched_all_abort     (sched_all_abort),
      .search_track_valid  (search_track_valid),
      .track_search_ready  (track_search_ready),
      .search_track_result (search_track_result),
      .sched_all_desc      (sched_all_desc),
      .sched_track_job     (sched_track_job),
      .sched_track_clear   (sched_track_clear),
      .cfg_track_epoch_wrap(cfg_track_epoch_wrap),
      .track_wr_valid      (track_wr_valid),
      .wr_track_ready      (wr_track_ready),
      .track_wr_result     (track_wr_result)
  );

  // Track jobs
  sdw_sched u_sched (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .ingest_sched_alloc_req  (ingest_sched_alloc_req),
      .sched_ingest_alloc_gnt  (sched_ingest_alloc_gnt),
      .sched_ingest_alloc_slot (sched_ingest_alloc_slot),
      .sched_ingest_alloc_seq  (sched_ingest_alloc_seq),
      .sched_ingest_alloc_bank (sched_ingest_alloc_bank),
      .ingest_sched_hdr_valid  (ingest_sched_hdr_valid),
      .ingest_sched_hdr        (ingest_sched_hdr),
      .ingest_sched_close_valid(ingest_sched_close_valid),
      .ingest_sched_close_slot (ingest_sched_close_slot),
      .drift_sched_evt_valid   (drift_sched_evt_valid),
      .drift_sched_evt         (drift_sched_evt),
      .cov_sched_end_valid     (cov_sched_end_valid),
      .cov_sched_end           (cov_sched_end),
      .ctx_sched_evt_valid     (ctx_sched_evt_valid),
      .ctx_sched_evt           (ctx_sched_evt),
      .sched_all_desc          (sched_all_desc),
      .sched_track_job         (sched_track_job),
      .sched_track_clear       (sched_track_clear),
      .sched_wr_head_valid     (sched_wr_head_valid),
      .sched_wr_head_slot      (sched_wr_head_slot),
      .sched_wr_head_desc      (sched_wr_head_desc),
      .sched_wr_head_stat      (sched_wr_head_stat),
      .wr_sched_issue          (wr_sched_issue),
      .wr_sched_retire         (wr_sched_retire),
      .sched_all_abort         (sched_all_abort),
      .cfg_sched_ctrl          (cfg_sched_ctrl),
      .sched_cfg_stat          (sched_cfg_stat)
  );

  // Hold registers and banks
  sdw_cfg u_cfg (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .sched_all_abort     (sched_all_abort),
      .psel                (psel),
      .penable             (penable),
      .pwrite              (pwrite),
      .paddr               (paddr),
      .pwdata              (pwdata),
      .pstrb               (pstrb),
      .pprot               (pprot),
      .pready              (pready),
      .prdata              (prdata),
      .pslverr             (pslverr),
      .m_axi_arvalid       (m_axi_arvalid),
      .m_axi_arready       (m_axi_arready),
      .m_axi_arid          (m_axi_arid),
      .m_axi_araddr        (m_axi_araddr),
      .m_axi_arlen         (m_axi_arlen),
      .m_axi_arsize        (m_axi_arsize),
      .m_axi_arburst       (m_axi_arburst),
      .m_axi_arcache       (m_axi_arcache),
      .m_axi_arprot        (m_axi_arprot),
      .m_axi_rvalid        (m_axi_rvalid),
      .m_axi_rready        (m_axi_rready),
      .m_axi_rid           (m_axi_rid),
      .m_axi_rdata         (m_axi_rdata),
      .m_axi_rresp         (m_axi_rresp),
      .m_axi_rlast         (m_axi_rlast),
      .cfg_sched_ctrl      (cfg_sched_ctrl),
      .sched_cfg_stat      (sched_cfg_stat),
      .cfg_all_tab         (cfg_all_tab),
      .cfg_all_dual        (cfg_all_dual),
      .drift_cfg_cal_valid (drift_cfg_cal_valid),
      .drift_cfg_cal_req   (drift_cfg_cal_req),
      .cfg_drift_cal_coef  (cfg_drift_cal_coef),
      .cfg_ctx_epoch_wrap  (cfg_ctx_epoch_wrap),
      .cfg_ctx_epoch_zero  (cfg_ctx_epoch_zero),
      .cfg_track_epoch_wrap(cfg_track_epoch_wrap),
      .cfg_wr_ring         (cfg_wr_ring),
      .wr_cfg_stat         (wr_cfg_stat),
      .cfg_wr_clear_err    (cfg_wr_clear_err),
      .wr_cfg_drop         (wr_cfg_drop),
      .irq                 (irq)
  );

  // Write records to the ring
  sdw_wr u_wr (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .sched_all_abort    (sched_all_abort),
      .track_wr_valid     (track_wr_valid),
      .wr_track_ready     (wr_track_ready),
      .track_wr_result    (track_wr_result),
      .sched_wr_head_valid(sched_wr_head_valid),
      .sched_wr_head_slot (sched_wr_head_slot),
      .sched_wr_head_desc (sched_wr_head_desc),
      .sched_wr_head_stat (sched_wr_head_stat),
      .wr_sched_issue     (wr_sched_issue),
      .wr_sched_retire    (wr_sched_retire),
      .cfg_wr_ring        (cfg_wr_ring),
      .wr_cfg_stat        (wr_cfg_stat),
      .cfg_wr_clear_err   (cfg_wr_clear_err),
      .wr_cfg_drop        (wr_cfg_drop),
      .m_axi_awvalid      (m_axi_awvalid),
      .m_axi_awready      (m_axi_awready),
      .m_axi_awid         (m_axi_awid),
      .m_axi_awaddr       (m_axi_awaddr),
      .m_axi_awlen        (m_axi_awlen),
      .m_axi_awsize       (m_axi_awsize),
      .m_axi_awburst      (m_axi_awburst),
      .m_axi_awcache      (m_axi_awcache),
      .m_axi_awprot       (m_axi_awprot),
      .m_axi_wvalid       (m_axi_wvalid),
      .m_axi_wready       (m_axi_wready),
      .m_axi_wdata        (m_axi_wdata),
      .m_axi_wstrb        (m_axi_wstrb),
      .m_axi_wlast        (m_axi_wlast),
      .m_axi_bvalid       (m_axi_bvalid),
      .m_axi_bready       (m_axi_bready),
      .m_axi_bid          (m_axi_bid),
      .m_axi_bresp        (m_axi_bresp)
  );

endmodule
