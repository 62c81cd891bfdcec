// Control-plane proof harness

module sdw_ctrl_formal
  import sdw_pkg::*;
#(
    parameter int unsigned IMAGE_BEATS      = IMG_BEATS,
    parameter int unsigned IMAGE_DUAL_BEATS = IMG_DUAL_BEATS
) (
    input logic clk,
    input logic rst_n,

    input logic                          ingest_sched_alloc_req,
    input logic                          ingest_sched_hdr_valid,
    input sdw_hdr_evt_t                  ingest_sched_hdr,
    input logic                          ingest_sched_close_valid,
    input logic              [JOB_W-1:0] ingest_sched_close_slot,
    input logic                          drift_sched_evt_valid,
    input sdw_drift_evt_t                drift_sched_evt,
    input logic                          cov_sched_end_valid,
    input sdw_end_evt_t                  cov_sched_end,
    input logic                          ctx_sched_evt_valid,
    input sdw_ctx_evt_t                  ctx_sched_evt,
    input logic                          track_wr_valid,
    input sdw_track_result_t             track_wr_result,
    input logic                          drift_cfg_cal_valid,
    input sdw_cal_req_t                  drift_cfg_cal_req,

    input logic                    psel,
    input logic                    penable,
    input logic                    pwrite,
    input logic [  APB_ADDR_W-1:0] paddr,
    input logic [  APB_DATA_W-1:0] pwdata,
    input logic [APB_DATA_W/8-1:0] pstrb,
    input logic [             2:0] pprot,

    input logic                  m_axi_awready,
    input logic                  m_axi_wready,
    input logic                  m_axi_bvalid,
    input logic [  AXI_ID_W-1:0] m_axi_bid,
    input logic [           1:0] m_axi_bresp,
    input logic                  m_axi_arready,
    input logic                  m_axi_rvalid,
    input logic [  AXI_ID_W-1:0] m_axi_rid,
    input logic [AXI_DATA_W-1:0] m_axi_rdata,
    input logic [           1:0] m_axi_rresp,
    input logic                  m_axi_rlast
);

  localparam logic [2:0] WR_WAIT = 3'd2;

  logic                              sched_ingest_alloc_gnt;
  logic             [     JOB_W-1:0] sched_ingest_alloc_slot;
  logic             [     SEQ_W-1:0] sched_ingest_alloc_seq;
  logic                              sched_ingest_alloc_bank;
  sdw_job_desc_t    [    N_JOBS-1:0] sched_all_desc;
  sdw_track_job_t   [    N_JOBS-1:0] sched_track_job;
  logic                              sched_wr_head_valid;
  logic             [     JOB_W-1:0] sched_wr_head_slot;
  sdw_job_desc_t                     sched_wr_head_desc;
  sdw_job_stat_t                     sched_wr_head_stat;
  logic                              wr_sched_issue;
  logic                              wr_sched_retire;
  logic                              sched_all_abort;
  sdw_ctrl_t                         cfg_sched_ctrl;
  sdw_sched_stat_t                   sched_cfg_stat;
  sdw_track_clear_t                  sched_track_clear;
  sdw_bank_tab_t    [   N_BANKS-1:0] cfg_all_tab;
  sdw_bank_dual_t   [   N_BANKS-1:0] cfg_all_dual;
  sdw_cal_coef_t                     cfg_drift_cal_coef;
  logic                              cfg_ctx_epoch_wrap;
  logic                              cfg_ctx_epoch_zero;
  logic                              cfg_track_epoch_wrap;
  sdw_ring_cfg_t                     cfg_wr_ring;
  sdw_ring_stat_t                    wr_cfg_stat;
  logic                              cfg_wr_clear_err;
  logic                              wr_cfg_drop;
  logic                              wr_track_ready;
  logic                              irq;
  logic                              pready;
  logic             [APB_DATA_W-1:0] prdata;
  logic                              pslverr;
  logic                              m_axi_awvalid;
  logic             [  AXI_ID_W-1:0] m_axi_awid;
  logic             [AXI_ADDR_W-1:0] m_axi_awaddr;
  logic             [ AXI_LEN_W-1:0] m_axi_awlen;
  logic             [           2:0] m_axi_awsize;
  logic             [           1:0] m_axi_awburst;
  logic             [           3:0] m_axi_awcache;
  logic             [           2:0] m_axi_awprot;
  logic                              m_axi_wvalid;
  logic             [AXI_DATA_W-1:0] m_axi_wdata;
  logic             [           7:0] m_axi_wstrb;
  logic                              m_axi_wlast;
  logic                              m_axi_bready;
  logic                              m_axi_arvalid;
  logic             [  AXI_ID_W-1:0] m_axi_arid;
  logic             [AXI_ADDR_W-1:0] m_axi_araddr;
  logic             [ AXI_LEN_W-1:0] m_axi_arlen;
  logic             [           2:0] m_axi_arsize;
  logic             [           1:0] m_axi_arburst;
  logic             [           3:0] m_axi_arcache;
  logic             [           2:0] m_axi_arprot;
  logic                              m_axi_rready;

  // Start from reset
  logic                              started_q = 1'b0;

  always @(posedge clk) started_q <= 1'b1;
  always @* if (!started_q) assume (!rst_n);

  // Reach a retired record, a commit flip with a job of the old bank in flight, the same flip
  // between a single and a dual bank, a record held by a full ring and a track clear after an
  // abort
  always @(posedge clk) if (rst_n) c_retire : cover (wr_sched_retire);
  always @(posedge clk)
    if (rst_n)
      c_flip_in_flight :
      cover (u_cfg.flip && u_cfg.active_valid_q && sched_cfg_stat.bank_busy[u_cfg.active_bank_q]);
  always @(posedge clk)
    if (rst_n)
      c_mode_flip_in_flight :
      cover (u_cfg.flip && u_cfg.active_valid_q && sched_cfg_stat.bank_busy[u_cfg.active_bank_q] &&
          cfg_all_dual[u_cfg.commit_bank_q].dual != cfg_sched_ctrl.dual);
  always @(posedge clk) if (rst_n) c_ring_full : cover (u_wr.state_q == WR_WAIT && u_wr.ring_full);
  always @(posedge clk) if (rst_n) c_track_clear : cover (sched_track_clear.valid != '0);

  sdw_sched u_sched (
      .clk                     (clk),
      .rst_n                   (rst_n),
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

  sdw_cfg #(
      .IMAGE_BEATS     (IMAGE_BEATS),
      .IMAGE_DUAL_BEATS(IMAGE_DUAL_BEATS)
  ) u_cfg (
      .clk                 (clk),
      .rst_n               (rst_n),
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

  sdw_wr u_wr (
      .clk                (clk),
      .rst_n              (rst_n),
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

  // Check the helper invariants of the induction
  sdw_ctrl_prop u_prop (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_valid     (u_sched.valid_q),
      .job_alloc_ptr (u_sched.alloc_ptr_q),
      .job_head_ptr  (u_sched.head_ptr_q),
      .bank_state    (u_cfg.bank_state_q),
      .commit_pending(u_cfg.commit_pending_q),
      .commit_bank   (u_cfg.commit_bank_q),
      .hold          (u_cfg.hold_q),
      .load_busy     (u_cfg.load_busy),
      .load_done     (u_cfg.load_done),
      .load_fail     (u_cfg.load_fail),
      .load_bank     (u_cfg.load_bank_q),
      .apb_state     (u_cfg.fe_state_q),
      .apb_data      (u_cfg.req_data_q),
      .apb_tail_delta(u_cfg.tail_delta_q),
      .ring_tail     (u_cfg.ring_tail_q),
      .ring_size_log2(u_cfg.ring_size_q),
      .cfg_occupancy (u_cfg.occupancy_q),
      .wr_state      (u_wr.state_q),
      .wr_head       (u_wr.head_q),
      .wr_occupancy  (u_wr.occupancy_q),
      .wr_drop       (u_wr.drop_q),
      .wr_done_count (u_wr.u_sdw_wr_chk.done_q)
  );

endmodule
