// Control-plane testbench

`timescale 1ns / 1ps

module tb_ctrl;
  import sdw_pkg::*;

  localparam realtime CLK_HALF = 1.25ns;
  localparam longint unsigned WATCHDOG_CYCLES = 3_000_000;
  localparam logic [AXI_ADDR_W-1:0] RING_ADDR = 40'h00_8000_0000;
  localparam logic [AXI_ADDR_W-1:0] IMAGE_AREA = 40'h01_0000_0A08;
  localparam int unsigned IMAGE_STRIDE = 'h1208;
  localparam int unsigned N_IMAGES = 64;
  localparam int unsigned N_DUAL_IMAGES = 8;
  localparam logic [AXI_ADDR_W-1:0] DUAL_AREA = 40'h02_0000_0F48;
  localparam int unsigned DUAL_STRIDE = 'h2148;
  localparam int unsigned CAL_BEAT0 = IMG_CAL_OFS / 8;
  localparam int unsigned CAL_BEAT1 = IMG_CAL1_OFS / 8;

  // Interrupt bits
  localparam int unsigned IRQ_WATERMARK = 0;
  localparam int unsigned IRQ_LOAD_DONE = 1;
  localparam int unsigned IRQ_LOAD_ERR = 2;
  localparam int unsigned IRQ_COMMIT_DONE = 3;
  localparam int unsigned IRQ_COMMIT_ERR = 4;
  localparam int unsigned IRQ_DRAINED = 5;
  localparam int unsigned IRQ_WRITE_ERR = 6;
  localparam int unsigned IRQ_DROP = 7;

  // Packet kinds
  localparam int K_SOLVE = 0;
  localparam int K_ACCUM = 1;
  localparam int K_INGEST_ERR = 2;
  localparam int K_DRIFT_ERR = 3;

  // Clock and reset
  logic clk;
  logic rst_n;
  logic rst_sync_n;

  initial clk = 1'b0;
  always #(CLK_HALF) clk = ~clk;

  // Give the asynchronous reset an edge before the first clock
  initial begin
    rst_n = 1'b1;
    #0.2 rst_n = 1'b0;
  end

  // Job table ports
  logic                               ingest_sched_alloc_req;
  logic                               sched_ingest_alloc_gnt;
  logic              [     JOB_W-1:0] sched_ingest_alloc_slot;
  logic              [     SEQ_W-1:0] sched_ingest_alloc_seq;
  logic                               sched_ingest_alloc_bank;
  logic                               ingest_sched_hdr_valid;
  sdw_hdr_evt_t                       ingest_sched_hdr;
  logic                               ingest_sched_close_valid;
  logic              [     JOB_W-1:0] ingest_sched_close_slot;
  logic                               drift_sched_evt_valid;
  sdw_drift_evt_t                     drift_sched_evt;
  logic                               cov_sched_end_valid;
  sdw_end_evt_t                       cov_sched_end;
  logic                               ctx_sched_evt_valid;
  sdw_ctx_evt_t                       ctx_sched_evt;
  sdw_job_desc_t     [    N_JOBS-1:0] sched_all_desc;
  logic                               sched_wr_head_valid;
  logic              [     JOB_W-1:0] sched_wr_head_slot;
  sdw_job_desc_t                      sched_wr_head_desc;
  sdw_job_stat_t                      sched_wr_head_stat;
  logic                               wr_sched_issue;
  logic                               wr_sched_retire;
  logic                               sched_all_abort;
  sdw_ctrl_t                          cfg_sched_ctrl;
  sdw_sched_stat_t                    sched_cfg_stat;
  sdw_track_job_t    [    N_JOBS-1:0] sched_track_job;
  sdw_track_clear_t                   sched_track_clear;

  // Configuration ports
  sdw_bank_tab_t     [   N_BANKS-1:0] cfg_all_tab;
  sdw_bank_dual_t    [   N_BANKS-1:0] cfg_all_dual;
  logic                               drift_cfg_cal_valid;
  sdw_cal_req_t                       drift_cfg_cal_req;
  sdw_cal_coef_t                      cfg_drift_cal_coef;
  logic                               cfg_ctx_epoch_wrap;
  logic                               cfg_ctx_epoch_zero;
  logic                               cfg_track_epoch_wrap;
  sdw_ring_cfg_t                      cfg_wr_ring;
  sdw_ring_stat_t                     wr_cfg_stat;
  logic                               cfg_wr_clear_err;
  logic                               wr_cfg_drop;
  logic                               track_wr_valid;
  logic                               wr_track_ready;
  sdw_track_result_t                  track_wr_result;
  logic                               irq;

  // APB
  logic                               psel;
  logic                               penable;
  logic                               pwrite;
  logic              [APB_ADDR_W-1:0] paddr;
  logic              [APB_DATA_W-1:0] pwdata;
  logic              [           3:0] pstrb;
  logic              [           2:0] pprot;
  logic                               pready;
  logic              [APB_DATA_W-1:0] prdata;
  logic                               pslverr;

  // AXI4
  logic                               m_axi_awvalid;
  logic                               m_axi_awready;
  logic              [  AXI_ID_W-1:0] m_axi_awid;
  logic              [AXI_ADDR_W-1:0] m_axi_awaddr;
  logic              [ AXI_LEN_W-1:0] m_axi_awlen;
  logic              [           2:0] m_axi_awsize;
  logic              [           1:0] m_axi_awburst;
  logic              [           3:0] m_axi_awcache;
  logic              [           2:0] m_axi_awprot;
  logic                               m_axi_wvalid;
  logic                               m_axi_wready;
  logic              [AXI_DATA_W-1:0] m_axi_wdata;
  logic              [           7:0] m_axi_wstrb;
  logic                               m_axi_wlast;
  logic                               m_axi_bvalid;
  logic                               m_axi_bready;
  logic              [  AXI_ID_W-1:0] m_axi_bid;
  logic              [           1:0] m_axi_bresp;
  logic                               m_axi_arvalid;
  logic                               m_axi_arready;
  logic              [  AXI_ID_W-1:0] m_axi_arid;
  logic              [AXI_ADDR_W-1:0] m_axi_araddr;
  logic              [ AXI_LEN_W-1:0] m_axi_arlen;
  logic              [           2:0] m_axi_arsize;
  logic              [           1:0] m_axi_arburst;
  logic              [           3:0] m_axi_arcache;
  logic              [           2:0] m_axi_arprot;
  logic                               m_axi_rvalid;
  logic                               m_axi_rready;
  logic              [  AXI_ID_W-1:0] m_axi_rid;
  logic              [AXI_DATA_W-1:0] m_axi_rdata;
  logic              [           1:0] m_axi_rresp;
  logic                               m_axi_rlast;

  logic              [          31:0] mem_seed;
  logic              [           7:0] mem_ready_percent;
  logic                               mem_rvalid;
  logic                               mem_rready;
  logic                               read_hold;

  // Design under test
  sdw_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_in_n (rst_n),
      .rst_out_n(rst_sync_n)
  );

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

  // Memory with random latency and backpressure
  sdw_tb_axi_mem #(
      .MAX_LATENCY(24)
  ) u_mem (
      .clk          (clk),
      .rst_n        (rst_n),
      .seed         (mem_seed),
      .ready_percent(mem_ready_percent),
      .awid         (m_axi_awid),
      .awaddr       (m_axi_awaddr),
      .awlen        (m_axi_awlen),
      .awsize       (m_axi_awsize),
      .awburst      (m_axi_awburst),
      .awvalid      (m_axi_awvalid),
      .awready      (m_axi_awready),
      .wdata        (m_axi_wdata),
      .wstrb        (m_axi_wstrb),
      .wlast        (m_axi_wlast),
      .wvalid       (m_axi_wvalid),
      .wready       (m_axi_wready),
      .bid          (m_axi_bid),
      .bresp        (m_axi_bresp),
      .bvalid       (m_axi_bvalid),
      .bready       (m_axi_bready),
      .arid         (m_axi_arid),
      .araddr       (m_axi_araddr),
      .arlen        (m_axi_arlen),
      .arsize       (m_axi_arsize),
      .arburst      (m_axi_arburst),
      .arvalid      (m_axi_arvalid),
      .arready      (m_axi_arready),
      .rid          (m_axi_rid),
      .rdata        (m_axi_rdata),
      .rresp        (m_axi_rresp),
      .rlast        (m_axi_rlast),
      .rvalid       (mem_rvalid),
      .rready       (mem_rready)
  );

  // Slow read data
  // A held load sees no read beat until its hold ends, while the memory takes its read addresses.
  assign m_axi_rvalid = mem_rvalid && !read_hold;
  assign mem_rready   = m_axi_rready && !read_hold;

  // Test state
  string           case_name;
  int unsigned     seed;
  int unsigned     rng;
  longint unsigned cycle;
  int unsigned     errors;

  // Report a mismatch
  function automatic void fail(input string message);
    errors++;
    $display("FAIL [%0d] %s", cycle, message);
    if (errors >= 10) begin
      $display("TEST FAILED ctrl %s: %s", case_name, message);
      $fatal(1, "stopping after %0d errors", errors);
    end
  endfunction

  function automatic int unsigned urand(input int unsigned range);
    rng = rng * 32'd1664525 + 32'd1013904223;
    return (range == 0) ? 0 : ((rng >> 7) % range);
  endfunction

  // Draw track fields, context slots and track registers from a stream of their own, so the
  // traffic of every case stays as it was before tracking
  int unsigned track_rng;

  function automatic int unsigned track_rand(input int unsigned range);
    track_rng = track_rng * 32'd22695477 + 32'd1;
    return (range == 0) ? 0 : ((track_rng >> 8) % range);
  endfunction

  function automatic logic [63:0] rand64();
    return {urand(32'hFFFF), urand(32'hFFFF), urand(32'hFFFF), urand(32'hFFFF)};
  endfunction

  always_ff @(posedge clk) cycle <= cycle + 1;

  // Bank images, as 64-bit words
  // Images 0 to N_IMAGES - 1 are release 1.0 images of IMG_BEATS beats, the ones after them dual
  // images of IMG_DUAL_BEATS beats in an area of their own.
  logic [63:0] image_word[N_IMAGES+N_DUAL_IMAGES][IMG_DUAL_BEATS];

  function automatic bit image_dual(input int k);
    return k >= N_IMAGES;
  endfunction

  function automatic int image_beats(input int k);
    return image_dual(k) ? IMG_DUAL_BEATS : IMG_BEATS;
  endfunction

  function automatic logic [AXI_ADDR_W-1:0] image_addr(input int k);
    if (image_dual(k)) return DUAL_AREA + AXI_ADDR_W'((k - N_IMAGES) * DUAL_STRIDE);
    return IMAGE_AREA + AXI_ADDR_W'(k * IMAGE_STRIDE);
  endfunction

  task automatic make_image(input int k, input bit bad_control);
    logic [63:0] w;
    for (int i = 0; i < IMG_DUAL_BEATS; i++) image_word[k][i] = rand64();
    w = rand64();
    w[3:0] = 4'(SWEEP_MIN + urand(SWEEP_MAX - SWEEP_MIN + 1));
    w[12:8] = 5'(1 + urand(30));
    w[IMG_DUAL_BIT] = image_dual(k);
    if (bad_control) w[3:0] = 4'(urand(2) ? 3 : 9);
    image_word[k][0] = w;
    for (int i = 0; i < image_beats(k); i++)
      u_mem.mem[image_addr(k)+AXI_ADDR_W'(8*i)] = image_word[k][i];
  endtask

  // Model images, and the tables the model reads from them
  localparam int MODEL_SINGLE_IMAGE = N_IMAGES - 2;
  localparam int MODEL_DUAL_IMAGE = N_IMAGES + N_DUAL_IMAGES - 1;

  string                 vec_path;
  bit                    model_loaded;
  sdw_bank_tab_t         model_tab    [2];
  sdw_bank_dual_t        model_dual   [2];
  logic           [31:0] model_cal    [2] [CAL_ENTRIES];

  function automatic int model_index(input int k);
    if (!model_loaded) return -1;
    if (k == MODEL_SINGLE_IMAGE) return 0;
    if (k == MODEL_DUAL_IMAGE) return 1;
    return -1;
  endfunction

  task automatic load_model_images();
    string names[2];
    int    beats;
    logic [63:0] words[IMG_DUAL_BEATS];
    logic [$bits(sdw_bank_tab_t)-1:0] tab_line[1];
    logic [$bits(sdw_bank_dual_t)-1:0] dual_line[1];
    logic [31:0] cal_lines[CAL_ENTRIES];
    int fd;
    names = '{"single", "dual"};
    for (int m = 0; m < 2; m++) begin
      int k;
      k = (m == 0) ? MODEL_SINGLE_IMAGE : MODEL_DUAL_IMAGE;
      beats = image_beats(k);
      fd = $fopen({vec_path, "/", names[m], "_image.hex"}, "r");
      if (fd == 0) begin
        $display("TEST FAILED ctrl %s: no model image in %s", case_name, vec_path);
        $fatal(1, "missing vectors");
      end
      $fclose(fd);
      $readmemh({vec_path, "/", names[m], "_image.hex"}, words, 0, beats - 1);
      $readmemh({vec_path, "/", names[m], "_tab.hex"}, tab_line);
      $readmemh({vec_path, "/", names[m], "_dual.hex"}, dual_line);
      $readmemh({vec_path, "/", names[m], "_cal.hex"}, cal_lines);
      for (int i = 0; i < beats; i++) begin
        image_word[k][i] = words[i];
        u_mem.mem[image_addr(k)+AXI_ADDR_W'(8*i)] = words[i];
      end
      if (image_dual(k) != words[0][IMG_DUAL_BIT])
        fail($sformatf("model %s image has DUAL %0d", names[m], words[0][IMG_DUAL_BIT]));
      model_tab[m]  = sdw_bank_tab_t'(tab_line[0]);
      model_dual[m] = sdw_bank_dual_t'(dual_line[0]);
      for (int e = 0; e < CAL_ENTRIES; e++) model_cal[m][e] = cal_lines[e];
    end
    model_loaded = 1'b1;
    $display("tb_ctrl: model images loaded from %s", vec_path);
  endtask

  // Calibration entry of an image, from the image layout, checked against the model's
  function automatic logic [31:0] image_cal(input int k, input int addr);
    logic [63:0] w;
    logic [31:0] value;
    int pol;
    int entry;
    pol = addr / CAL_POL_ENTRIES;
    entry = addr % CAL_POL_ENTRIES;
    w = image_word[k][(pol==0?CAL_BEAT0 : CAL_BEAT1)+entry/2];
    value = w[32*(entry%2)+:32];
    if (model_index(k) >= 0 && model_cal[model_index(k)][addr] != value)
      fail($sformatf(
           "calibration entry %0d of image %0d: layout %h, model %h",
           addr,
           k,
           value,
           model_cal[model_index(
               k
           )][addr]
           ));
    return value;
  endfunction

  // Compare a bank's flop tables with an image
  task automatic compare_tables(input int b, input int k);
    sdw_bank_tab_t t;
    logic [63:0] w;
    t = cfg_all_tab[b];
    w = image_word[k][0];
    if (t.sweeps != w[3:0] || t.el_steps != w[12:8] || t.ref_ant != w[20:16] ||
        t.smooth != w[IMG_SMOOTH_BIT])
      fail($sformatf("bank %0d control fields differ from image %0d", b, k));
    for (int m = 0; m < SUB_HALF; m++) begin
      w = image_word[k][IMG_SUB_OFS/8+m/2];
      if (t.sub_x[m] != w[32*(m%2)+:16] || t.sub_y[m] != w[32*(m%2)+16+:16])
        fail($sformatf("bank %0d subarray geometry of element %0d differs from image %0d", b, m, k
             ));
    end
    for (int e = 0; e < 8; e++) begin
      w = image_word[k][1+e/2];
      if (t.pos_x[e] != w[32*(e%2)+:16] || t.pos_y[e] != w[32*(e%2)+16+:16])
        fail($sformatf("bank %0d geometry of element %0d differs from image %0d", b, e, k));
    end
    for (int c = 0; c < 64; c++) begin
      w = image_word[k][8+c/4];
      if (t.scale[c] != w[16*(c%4)+:16])
        fail($sformatf("bank %0d scale of channel %0d differs from image %0d", b, c, k));
    end
    for (int a = 0; a < 32; a++) begin
      w = image_word[k][24+a/8];
      if (t.map[a].valid != w[8*(a%8)+7] || t.map[a].elem != w[8*(a%8)+:4])
        fail($sformatf("bank %0d map entry %0d differs from image %0d", b, a, k));
    end

    // Compare with the tables the model reads from its images
    if (model_index(k) >= 0) begin
      sdw_bank_dual_t want;
      want = model_dual[model_index(k)];
      if (!want.dual) want.pol = '0;
      if (t != model_tab[model_index(k)])
        fail($sformatf("bank %0d tables differ from the model's for image %0d", b, k));
      if (cfg_all_dual[b] != want)
        fail($sformatf("bank %0d polarization tables differ from the model's for image %0d", b, k));
    end

    // A single bank reads as polarization 0 on every port
    w = image_word[k][0];
    if (cfg_all_dual[b].dual != w[IMG_DUAL_BIT])
      fail($sformatf(
           "bank %0d DUAL %0d, image %0d has %0d", b, cfg_all_dual[b].dual, k, w[IMG_DUAL_BIT]));
    for (int a = 0; a < 32; a++) begin
      w = image_word[k][24+a/8];
      if (cfg_all_dual[b].pol[a] != (w[8*(a%8)+IMG_MAP_POL_BIT] && image_dual(k)))
        fail($sformatf("bank %0d polarization of map entry %0d differs from image %0d", b, a, k));
    end
  endtask

  bit tables_busy;
  int tables_bank;
  int tables_image;

  task automatic check_tables(input int b, input int k);
    tables_bank  = b;
    tables_image = k;
    tables_busy  = 1'b1;
    wait (!tables_busy);
  endtask

  initial begin
    tables_busy = 1'b0;
    forever begin
      wait (tables_busy);
      compare_tables(tables_bank, tables_image);
      tables_busy = 1'b0;
    end
  end

  // APB master, one transfer at a time
  bit          apb_busy;
  bit          apb_req_write;
  logic [11:0] apb_req_addr;
  logic [31:0] apb_req_data;
  logic [ 3:0] apb_req_strb;
  logic [31:0] apb_rsp_data;
  bit          apb_rsp_err;

  // Hand the transfer to the master process and wait for it.
  // Every helper below is inlined at each call by Verilator, so the bus cycles live in one process.
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     output logic [31:0] rdata, output bit err, input logic [3:0] strb = 4'hF);
    apb_req_write = write;
    apb_req_addr  = addr;
    apb_req_data  = data;
    apb_req_strb  = strb;
    apb_busy      = 1'b1;
    wait (!apb_busy);
    rdata = apb_rsp_data;
    err   = apb_rsp_err;
  endtask

  initial begin
    apb_busy = 1'b0;
    forever begin
      wait (apb_busy);
      @(negedge clk);
      psel    = 1'b1;
      penable = 1'b0;
      pwrite  = apb_req_write;
      paddr   = apb_req_addr;
      pwdata  = apb_req_data;
      pstrb   = apb_req_strb;
      @(negedge clk);
      penable = 1'b1;
      do @(negedge clk); while (!pready);
      apb_rsp_data = prdata;
      apb_rsp_err  = pslverr;
      @(posedge clk);
      #0.1 psel = 1'b0;
      penable  = 1'b0;
      apb_busy = 1'b0;
    end
  end

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data,
                           input bit expect_err = 0);
    logic [31:0] rd;
    bit err;
    apb(1'b1, addr, data, rd, err);
    if (err != expect_err)
      fail($sformatf("write %h to %h: pslverr %0d, expected %0d", data, addr, err, expect_err));
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data);
    bit err;
    apb(1'b0, addr, '0, data, err);
    if (err) fail($sformatf("read of %h refused", addr));
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] value,
                            input logic [31:0] mask = '1);
    logic [31:0] data;
    reg_read(addr, data);
    if ((data & mask) != (value & mask))
      fail($sformatf("register %h reads %h, expected %h (mask %h)", addr, data, value, mask));
  endtask

  // Packets
  typedef struct {
    int                kind;
    int                duration;
    sdw_hdr_t          hdr;
    sdw_status_e       err;
    logic [2:0]        n_snap;
    logic [15:0]       offset;
    logic              ref_outside;
    logic              restart;
    logic [15:0]       count;
    sdw_result_t       result;
    sdw_track_fields_t fields;
  } packet_t;

  typedef struct {
    packet_t                  pkt;
    int                       slot;
    logic                     bank;
    int                       commits_at_grant;
    int                       done_at_grant;
    sdw_bank_tab_t            tab_at_grant;
    sdw_bank_dual_t           dual_at_grant;
    sdw_hdr_t                 hdr;
    logic [15:0]              offset;
    logic                     ref_outside;
    logic                     dual;
    logic [2:0]               n_snap;
    sdw_status_e              status;
    logic                     restart;
    logic [15:0]              count;
    logic                     written;
    logic                     is_solve;
    logic                     aborted;
    logic                     issued;
    logic                     closed;
    logic                     lookup;
    sdw_track_param_t         track_param;
    sdw_job_param_t           param;
    logic [TRACK_INDEX_W-1:0] index;
    longint unsigned          grant_cycle;
  } job_t;

  packet_t        packet_q             [      $];
  job_t           jobs                 [int];
  int             order_q              [      $];
  int             dp_q                 [      $];
  int             expect_q             [      $];
  int             slot_seq             [ N_JOBS];
  int             next_seq;
  int             commits_accepted;
  int             commits_done;
  int             bank_of_epoch        [int];
  int             bank_image           [N_BANKS];
  int             last_epoch;
  bit             pending_written;
  int             pending_written_seq;
  int             pending_written_wait;
  int             records_seen;
  int             cal_pol1_reads;
  int             dual_records;
  int             dual_aborted_records;
  int             aborted_records;
  int             dual_error_records;
  int             ref_outside_records;
  int             mode_flips_in_flight;
  int             drops_seen;
  int             ring_log2;
  logic    [31:0] tail;
  int             ingest_hold;

  function automatic packet_t random_packet(input int kind, input int duration);
    packet_t p;
    p.kind = kind;
    p.duration = duration;
    p.hdr.dev_addr = {urand(32'hFFFF), urand(32'hFFFF), urand(32'hFFFF)};
    p.hdr.channel = 6'(urand(64));
    p.hdr.cte_len = 5'(2 + urand(19));
    p.hdr.slot_2us = urand(2) == 1;
    p.hdr.timestamp = {urand(32'hFFFF), urand(32'hFFFF)};
    p.err = ST_OK;
    if (kind == K_INGEST_ERR) p.err = sdw_status_e'(8'h10 + urand(4));
    if (kind == K_DRIFT_ERR) p.err = sdw_status_e'(8'h20 + urand(4));
    p.n_snap = 3'(1 + urand(4));
    p.offset = 16'(urand(32'hFFFF));
    p.ref_outside = urand(2) == 1;
    p.restart = urand(2) == 1;
    p.count = 16'(urand(32'hFFFF));
    p.result = '0;
    p.result.n_src = 2'(urand(4));
    for (int s = 0; s < MAX_SRC; s++) begin
      p.result.peak[s].az   = 12'(urand(3600));
      p.result.peak[s].el   = 10'(urand(901));
      p.result.peak[s].cost = {urand(32'hFFFF), urand(32'hFFFF)};
    end
    p.result.quality = {urand(32'hFFFF), urand(32'hFFFF), urand(32'hFFFF), urand(32'hFFFF)};

    // Track fields as track gives them, zero without a peak
    p.fields = '0;
    if (p.result.n_src != 0) begin
      p.fields.az = 12'(track_rand(3600));
      p.fields.el = 10'(track_rand(901));
      p.fields.state = sdw_track_state_e'(1 + track_rand(3));
      p.fields.peak = 2'(track_rand(int'(p.result.n_src)));
      p.fields.updates = 8'(track_rand(256));
      p.fields.residual = 16'(track_rand(32'h1_0000));
    end
    return p;
  endfunction

  function automatic packet_t any_packet();
    int r;
    r = urand(10);
    return random_packet(
        r < 5 ? K_SOLVE : r < 7 ? K_ACCUM : r < 9 ? K_INGEST_ERR : K_DRIFT_ERR, 6 + urand(60)
    );
  endfunction

  // Expected record of a job
  function automatic logic [7:0][63:0] expected_record(input int seq);
    logic [7:0][63:0] r;
    job_t j;
    logic [1:0] n_src;
    sdw_status_e status;
    j = jobs[seq];
    r = '0;
    n_src = 0;
    status = j.status;
    if (j.aborted) begin
      status = ST_ABORTED;
    end else if (j.is_solve) begin
      n_src  = j.pkt.result.n_src;
      status = (n_src == 0) ? ST_NO_SOURCE : ST_OK;
    end
    r[0][15:0] = 16'(seq);
    r[0][23:16] = status;
    r[0][25:24] = n_src;
    r[0][30] = j.written;
    r[0][60] = j.lookup;
    r[0][REC_DUAL_BIT] = j.dual;
    r[0][31] = j.bank;
    r[0][53:48] = j.hdr.channel;
    r[0][58:54] = j.hdr.cte_len;
    r[0][59] = j.hdr.slot_2us;
    r[1][47:0] = j.hdr.dev_addr;
    r[2][31:0] = j.hdr.timestamp;

    // Keep computed fields only for a job that was not aborted
    if (!j.aborted) begin
      r[0][28:26] = j.n_snap;
      r[0][29] = j.restart;
      r[0][REC_REF_OUTSIDE_BIT] = j.ref_outside;
      r[1][63:48] = j.offset;
      r[2][47:32] = j.count;
    end
    if (!j.aborted && j.is_solve) begin
      for (int s = 0; s < MAX_SRC; s++) begin
        if (s < n_src) begin
          r[3+s][11:0]  = j.pkt.result.peak[s].az;
          r[3+s][25:16] = j.pkt.result.peak[s].el;
          r[3+s][63:32] = j.pkt.result.peak[s].cost;
        end
      end
      r[6] = {
        j.pkt.result.quality.mdl_margin,
        j.pkt.result.quality.log2_noise,
        j.pkt.result.quality.log2_lnext,
        j.pkt.result.quality.log2_lmax
      };
      r[7][11:0] = j.pkt.fields.az;
      r[7][25:16] = j.pkt.fields.el;
      r[7][27:26] = j.pkt.fields.state;
      r[7][29:28] = j.pkt.fields.peak;
      r[7][39:32] = j.pkt.fields.updates;
      r[7][63:48] = j.pkt.fields.residual;
    end
    return r;
  endfunction

  // Stand-in for ingest
  typedef enum int {
    ING_IDLE,
    ING_REQ,
    ING_OPEN
  } ing_state_e;
  ing_state_e ing_state;
  packet_t    ing_pkt;
  int         ing_beat;
  int         ing_seq;

  always @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      ing_state = ING_IDLE;
      ingest_sched_alloc_req <= 1'b0;
      ingest_sched_hdr_valid <= 1'b0;
      ingest_sched_close_valid <= 1'b0;
      ingest_sched_hdr <= '0;
      ingest_sched_close_slot <= '0;
    end else begin
      ingest_sched_hdr_valid   <= 1'b0;
      ingest_sched_close_valid <= 1'b0;
      unique case (ing_state)
        ING_IDLE: begin
          if (packet_q.size() != 0 && ingest_hold == 0) begin
            ing_pkt = packet_q.pop_front();
            ingest_sched_alloc_req <= 1'b1;
            ing_state = ING_REQ;
          end
        end
        ING_REQ: begin
          if (sched_ingest_alloc_gnt) begin
            job_t j;
            ing_seq = int'(sched_ingest_alloc_seq);
            if (ing_seq != (next_seq & 16'hFFFF))
              fail($sformatf("granted sequence %0d, expected %0d", ing_seq, next_seq & 16'hFFFF));
            next_seq++;
            j.pkt = ing_pkt;
            j.hdr = '0;
            j.offset = '0;
            j.ref_outside = 1'b0;
            j.dual = image_dual(bank_image[sched_ingest_alloc_bank]);
            j.n_snap = '0;
            j.restart = 1'b0;
            j.count = '0;
            j.written = 1'b0;
            j.is_solve = 1'b0;
            j.aborted = 1'b0;
            j.issued = 1'b0;
            j.closed = 1'b0;
            j.lookup = 1'b0;
            j.track_param = cfg_sched_ctrl.track;
            j.param = cfg_sched_ctrl.param;
            j.index = '0;
            j.grant_cycle = cycle;
            j.slot = int'(sched_ingest_alloc_slot);
            j.bank = sched_ingest_alloc_bank;
            j.commits_at_grant = commits_accepted;
            j.done_at_grant = commits_done;
            j.tab_at_grant = cfg_all_tab[sched_ingest_alloc_bank];
            j.dual_at_grant = cfg_all_dual[sched_ingest_alloc_bank];
            j.status = ST_OK;
            jobs[ing_seq] = j;
            slot_seq[j.slot] = ing_seq;
            order_q.push_back(ing_seq);
            dp_q.push_back(ing_seq);
            expect_q.push_back(ing_seq);
            ingest_sched_alloc_req <= 1'b0;
            ing_beat  = 1;
            ing_state = ING_OPEN;
          end
        end
        default: begin
          ing_beat++;
          if (ing_beat == 3) begin
            ingest_sched_hdr_valid <= 1'b1;
            ingest_sched_hdr.slot  <= JOB_W'(jobs[ing_seq].slot);
            ingest_sched_hdr.hdr   <= ing_pkt.hdr;
          end
          if (ing_beat == ing_pkt.duration) begin
            ingest_sched_close_valid <= 1'b1;
            ingest_sched_close_slot  <= JOB_W'(jobs[ing_seq].slot);
            ing_state = ING_IDLE;
          end
        end
      endcase
    end
  end

  // Stand-in for drift, cov, ctx, jac, order and search
  int sweep_bank;
  int sweep_addr;
  int sweep_left;
  int cal_reads_checked;
  int dp_step;
  int dp_wait;
  int dp_seq;
  logic cal_pipe_valid[2];
  logic [31:0] cal_pipe_expect[2];

  always @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      dp_step = 0;
      dp_wait = 0;
      sweep_left = 0;
      pending_written = 0;
      drift_sched_evt_valid <= 1'b0;
      cov_sched_end_valid <= 1'b0;
      ctx_sched_evt_valid <= 1'b0;
      track_wr_valid <= 1'b0;
      drift_cfg_cal_valid <= 1'b0;
      drift_sched_evt <= '0;
      cov_sched_end <= '0;
      ctx_sched_evt <= '0;
      track_wr_result <= '0;
      drift_cfg_cal_req <= '0;
      cal_pipe_valid[0] = 0;
      cal_pipe_valid[1] = 0;
    end else begin
      drift_sched_evt_valid <= 1'b0;
      cov_sched_end_valid   <= 1'b0;
      ctx_sched_evt_valid   <= 1'b0;
      drift_cfg_cal_valid   <= 1'b0;

      // Check calibration reads two cycles on
      if (cal_pipe_valid[1] && cfg_drift_cal_coef != cal_pipe_expect[1])
        fail($sformatf(
             "calibration read gave %h, expected %h", cfg_drift_cal_coef, cal_pipe_expect[1]));
      if (cal_pipe_valid[1]) cal_reads_checked++;
      cal_pipe_valid[1]  = cal_pipe_valid[0];
      cal_pipe_expect[1] = cal_pipe_expect[0];
      cal_pipe_valid[0]  = drift_cfg_cal_valid;
      if (drift_cfg_cal_valid) begin
        logic [63:0] w;
        int e;
        e = int'(drift_cfg_cal_req.addr);
        if (e >= CAL_POL_ENTRIES) cal_pol1_reads++;
        cal_pipe_expect[0] = image_cal(bank_image[drift_cfg_cal_req.bank], e);
      end

      // Read a whole calibration table back when asked
      if (sweep_left != 0) begin
        drift_cfg_cal_valid <= 1'b1;
        drift_cfg_cal_req   <= '{bank: 1'(sweep_bank), addr: CAL_ADDR_W'(sweep_addr)};
        sweep_addr++;
        sweep_left--;
      end

      if (track_wr_valid && wr_track_ready) track_wr_valid <= 1'b0;

      if (sched_all_abort) begin
        if (dp_step == 4 && urand(2) == 1) begin
          pending_written = 1;
          pending_written_seq = dp_seq;
          pending_written_wait = 1 + urand(16);
        end
        dp_q.delete();
        dp_step = 0;
        track_wr_valid <= 1'b0;
      end else begin
        if (pending_written) begin
          pending_written_wait--;
          if (pending_written_wait == 0) begin
            pending_written = 0;
            ctx_sched_evt_valid <= 1'b1;
            ctx_sched_evt <= '{
                slot: JOB_W'(jobs[pending_written_seq].slot),
                kind: CTX_EVT_WRITTEN,
                restart: jobs[pending_written_seq].pkt.restart,
                solve_job: jobs[pending_written_seq].pkt.kind == K_SOLVE,
                count: jobs[pending_written_seq].pkt.count,
                index: '0
            };
          end
        end
        if (dp_step == 0) begin
          if (dp_q.size() != 0 && jobs[dp_q[0]].closed) begin
            dp_seq  = dp_q.pop_front();
            dp_step = 1;
            dp_wait = urand(12);
          end
        end else if (dp_wait != 0) begin
          dp_wait--;
          if (urand(3) == 0) begin
            drift_cfg_cal_valid <= 1'b1;
            drift_cfg_cal_req <= '{
                bank: jobs[dp_seq].bank,
                addr: CAL_ADDR_W'(urand(jobs[dp_seq].dual ? CAL_ENTRIES : CAL_POL_ENTRIES))
            };
          end
        end else if (!pending_written || (dp_step != 3 && dp_step != 4)) begin
          job_t j;
          j = jobs[dp_seq];
          dp_wait = urand(20);
          unique case (dp_step)
            1: begin
              drift_sched_evt_valid <= 1'b1;
              drift_sched_evt <= '{
                  slot: JOB_W'(j.slot),
                  offset_step: (j.pkt.kind == K_INGEST_ERR) ? 16'h0 : j.pkt.offset,
                  ref_outside: (j.pkt.kind == K_INGEST_ERR) ? 1'b0 : j.pkt.ref_outside
              };
              dp_step = 2;
            end
            2: begin
              cov_sched_end_valid <= 1'b1;
              cov_sched_end <= '{
                  slot: JOB_W'(j.slot),
                  status: j.pkt.err,
                  n_snap: (j.pkt.err == ST_OK) ? j.pkt.n_snap : 3'd0
              };
              dp_step = (j.pkt.err == ST_OK) ? 3 : 0;
            end
            3: begin
              ctx_sched_evt_valid <= 1'b1;
              ctx_sched_evt <= '{
                  slot: JOB_W'(j.slot),
                  kind: CTX_EVT_LOOKUP,
                  restart: j.pkt.restart,
                  solve_job: j.pkt.kind == K_SOLVE,
                  count: j.pkt.count,
                  index: CTX_INDEX_W'(track_rand(N_TRACKS))
              };
              dp_step = 4;
            end
            4: begin
              ctx_sched_evt_valid <= 1'b1;
              ctx_sched_evt <= '{
                  slot: JOB_W'(j.slot),
                  kind: CTX_EVT_WRITTEN,
                  restart: j.pkt.restart,
                  solve_job: j.pkt.kind == K_SOLVE,
                  count: j.pkt.count,
                  index: '0
              };
              dp_step = (j.pkt.kind == K_SOLVE) ? 5 : 0;
              dp_wait = 20 + urand(200);
            end
            5: begin
              if (!track_wr_valid) begin
                track_wr_valid <= 1'b1;
                track_wr_result.result <= j.pkt.result;
                track_wr_result.result.tag <= '{slot: JOB_W'(j.slot), seq: SEQ_TAG_W'(dp_seq)};
                track_wr_result.fields <= j.pkt.fields;
                dp_step = 6;
              end
            end
            default: begin
              if (!track_wr_valid || wr_track_ready) dp_step = 0;
            end
          endcase
        end
      end
    end
  end

  // Track view of the job table: parameters from the grant, slots from the lookups, and the clears
  // of an abort in the cycle after it
  logic [N_JOBS-1:0]                    clear_expect;
  logic [N_JOBS-1:0][TRACK_INDEX_W-1:0] clear_expect_index;
  int                                   track_clears_checked;
  int                                   track_jobs_checked;

  function automatic void check_track_clear();
    for (int s = 0; s < N_JOBS; s++) begin
      if (sched_track_clear.valid[s] != clear_expect[s]) begin
        fail($sformatf(
             "track clear of entry %0d is %0d, expected %0d",
             s,
             sched_track_clear.valid[s],
             clear_expect[s]
             ));
      end else if (clear_expect[s]) begin
        if (sched_track_clear.index[s] != clear_expect_index[s])
          fail($sformatf(
               "track clear of entry %0d names slot %0d, expected %0d",
               s,
               sched_track_clear.index[s],
               clear_expect_index[s]
               ));
        track_clears_checked++;
      end
    end
    clear_expect = '0;
  endfunction

  function automatic void check_track_job();
    foreach (order_q[i]) begin
      job_t j;
      j = jobs[order_q[i]];
      if (j.grant_cycle != cycle) begin
        if (sched_track_job[j.slot].param != j.track_param)
          fail($sformatf("track parameters of job %0d differ from those at its grant", order_q[i]));
        if (sched_all_desc[j.slot].param != j.param)
          fail($sformatf("job parameters of job %0d differ from those at its grant", order_q[i]));
        if (j.lookup && sched_track_job[j.slot].index != j.index)
          fail($sformatf(
               "job %0d shows context slot %0d, its lookup chose %0d",
               order_q[i],
               sched_track_job[j.slot].index,
               j.index
               ));
        track_jobs_checked++;
      end
    end
  endfunction

  // Follow the job table as the specification describes it
  always @(posedge clk) begin
    if (!rst_sync_n) begin
      clear_expect = '0;
    end else begin
      check_track_job();
      check_track_clear();
      if (ingest_sched_hdr_valid) jobs[slot_seq[ingest_sched_hdr.slot]].hdr = ingest_sched_hdr.hdr;
      if (ingest_sched_close_valid) jobs[slot_seq[ingest_sched_close_slot]].closed = 1;
      if (drift_sched_evt_valid && !jobs[slot_seq[drift_sched_evt.slot]].aborted) begin
        jobs[slot_seq[drift_sched_evt.slot]].offset = drift_sched_evt.offset_step;
        jobs[slot_seq[drift_sched_evt.slot]].ref_outside = drift_sched_evt.ref_outside;
      end
      if (cov_sched_end_valid && !jobs[slot_seq[cov_sched_end.slot]].aborted) begin
        jobs[slot_seq[cov_sched_end.slot]].n_snap = cov_sched_end.n_snap;
        if (cov_sched_end.status != ST_OK)
          jobs[slot_seq[cov_sched_end.slot]].status = cov_sched_end.status;
      end
      if (ctx_sched_evt_valid) begin
        int s;
        s = slot_seq[ctx_sched_evt.slot];
        if (ctx_sched_evt.kind == CTX_EVT_LOOKUP && !jobs[s].aborted) begin
          jobs[s].restart = ctx_sched_evt.restart;
          jobs[s].count = ctx_sched_evt.count;
          jobs[s].is_solve = ctx_sched_evt.solve_job;
          jobs[s].lookup = 1;
          jobs[s].index = ctx_sched_evt.index;
        end
        if (ctx_sched_evt.kind == CTX_EVT_WRITTEN) begin
          jobs[s].written = 1;
          if (!jobs[s].is_solve && !jobs[s].aborted) jobs[s].status = ST_ACCUMULATED;
        end
      end
      if (wr_sched_issue && order_q.size() != 0) jobs[order_q[0]].issued = 1;

      // Expect a track clear after this abort for every job it aborts that was looked up
      // A head that retires in the abort cycle after a drop is not aborted.
      if (sched_all_abort) begin
        foreach (order_q[i]) begin
          if (!(i == 0 && jobs[order_q[i]].issued)) begin
            jobs[order_q[i]].aborted = 1;
            if (jobs[order_q[i]].lookup && !(i == 0 && wr_sched_retire)) begin
              clear_expect[jobs[order_q[i]].slot] = 1'b1;
              clear_expect_index[jobs[order_q[i]].slot] = jobs[order_q[i]].index;
            end
          end
        end
      end
      if (wr_sched_retire) begin
        int s;
        if (order_q.size() == 0) begin
          fail("retire with no job outstanding");
        end else begin
          s = order_q.pop_front();
          if (cfg_all_tab[jobs[s].bank] != jobs[s].tab_at_grant ||
              cfg_all_dual[jobs[s].bank] != jobs[s].dual_at_grant)
            fail($sformatf("tables of bank %0d changed during job %0d", jobs[s].bank, s));
        end
      end
    end
  end

  // Check one record against the expected job
  task automatic check_record(input logic [7:0][63:0] got, input int seq);
    logic [7:0][63:0] want;
    int epoch;
    want = expected_record(seq);
    epoch = int'(got[0][47:32]);
    want[0][47:32] = got[0][47:32];
    if (got != want) begin
      for (int b = 0; b < 8; b++) begin
        if (got[b] != want[b])
          $display("  record %0d beat %0d: got %h, expected %h", seq, b, got[b], want[b]);
      end
      fail($sformatf("record of sequence %0d differs", seq));
    end
    if (!bank_of_epoch.exists(epoch) || bank_of_epoch[epoch] != int'(got[0][31]))
      fail($sformatf("record %0d carries epoch %0d with bank %0d", seq, epoch, got[0][31]));
    if (epoch < last_epoch)
      fail($sformatf("record %0d epoch %0d after epoch %0d", seq, epoch, last_epoch));
    if (epoch > jobs[seq].commits_at_grant || epoch < jobs[seq].done_at_grant)
      fail($sformatf(
           "record %0d epoch %0d outside %0d..%0d",
           seq,
           epoch,
           jobs[seq].done_at_grant,
           jobs[seq].commits_at_grant
           ));
    last_epoch = epoch;
    if (got[0][23:16] == ST_ABORTED) aborted_records++;
    if (got[0][REC_DUAL_BIT]) begin
      dual_records++;
      if (got[0][23:16] == ST_ABORTED) dual_aborted_records++;
      if (got[0][23:16] >= 8'h10) dual_error_records++;
    end
    if (got[0][REC_REF_OUTSIDE_BIT]) ref_outside_records++;
  endtask

  // Consume records as software would
  task automatic consume_ring(input bit drop_mode);
    logic [31:0] head;
    logic [7:0][63:0] got;
    reg_read(REG_RING_HEAD, head);
    while (tail != head) begin
      logic [AXI_ADDR_W-1:0] a;
      int seq;
      a = RING_ADDR + AXI_ADDR_W'(64 * (tail & ((1 << ring_log2) - 1)));
      for (int b = 0; b < 8; b++) got[b] = u_mem.peek(a + AXI_ADDR_W'(8 * b));
      seq = int'(got[0][15:0]);
      while (expect_q.size() != 0 && (expect_q[0] & 16'hFFFF) != seq && drop_mode) begin
        void'(expect_q.pop_front());
        drops_seen++;
      end
      if (expect_q.size() == 0) begin
        fail($sformatf("unexpected record with sequence %0d", seq));
      end else if ((expect_q[0] & 16'hFFFF) != seq) begin
        fail($sformatf("record with sequence %0d, expected %0d", seq, expect_q[0] & 16'hFFFF));
        void'(expect_q.pop_front());
      end else begin
        check_record(got, expect_q.pop_front());
      end
      records_seen++;
      tail++;
      reg_write(REG_RING_TAIL, tail);
    end
  endtask

  bit consume_busy;
  bit consume_drop_mode;

  task automatic consume(input bit drop_mode = 0);
    consume_drop_mode = drop_mode;
    consume_busy      = 1'b1;
    wait (!consume_busy);
  endtask

  initial begin
    consume_busy = 1'b0;
    forever begin
      wait (consume_busy);
      consume_ring(consume_drop_mode);
      consume_busy = 1'b0;
    end
  end

  // Wait for a condition with a cycle limit
  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic run_until_quiet(input int limit, input bit drop_mode = 0,
                                 input bit table_only = 0);
    int spins;
    spins = 0;
    while ((((packet_q.size() != 0 || ing_state != ING_IDLE) && !table_only) || order_q.size() != 0 ||
            (expect_q.size() != 0 && !drop_mode)) && spins < limit) begin
      consume(drop_mode);
      wait_cycles(20);
      spins++;
    end
    consume(drop_mode);
    if (drop_mode) begin
      drops_seen += expect_q.size();
      expect_q.delete();
    end
    if (spins >= limit)
      fail($sformatf(
           "traffic did not drain: %0d packets queued, %0d jobs, %0d records expected",
           packet_q.size(),
           order_q.size(),
           expect_q.size()
           ));
  endtask

  // Watch the loader's reads: inside the image, at most 16 beats, never across 4 KB
  int load_image;
  int load_beats_read;
  int load_bursts;

  // Hold the read data of the next load from its first read address on
  int unsigned read_hold_cycles;
  int unsigned read_hold_request;
  int unsigned read_hold_served;
  int unsigned read_hold_left;
  int read_hold_beats;

  always @(posedge clk) begin
    if (read_hold_request != read_hold_served && m_axi_arvalid && m_axi_arready) begin
      read_hold_served <= read_hold_request;
      read_hold_left   <= read_hold_cycles;
    end else if (read_hold_left != 0) begin
      read_hold_left <= read_hold_left - 1;
      if (read_hold_left == 1) read_hold_beats = load_beats_read;
    end
  end

  assign read_hold = (read_hold_request != read_hold_served) || (read_hold_left != 0);

  always @(posedge clk) begin
    if (rst_sync_n && m_axi_arvalid && m_axi_arready) begin
      logic [AXI_ADDR_W-1:0] first;
      logic [AXI_ADDR_W-1:0] last;
      first = m_axi_araddr;
      last  = m_axi_araddr + AXI_ADDR_W'(8 * (int'(m_axi_arlen) + 1)) - 1;
      if (load_image < 0) begin
        fail($sformatf("read burst at %h with no load started", first));
      end else if (first < image_addr(
              load_image
          ) || last >= image_addr(
              load_image
          ) + AXI_ADDR_W'(8 * image_beats(
              load_image
          ))) begin
        fail($sformatf("read burst %h..%h outside image %0d", first, last, load_image));
      end
      if (m_axi_arlen > 15) fail($sformatf("read burst of %0d beats", int'(m_axi_arlen) + 1));
      if (first[AXI_ADDR_W-1:12] != last[AXI_ADDR_W-1:12])
        fail($sformatf("read burst %h..%h crosses 4 KB", first, last));
      load_beats_read += int'(m_axi_arlen) + 1;
      load_bursts++;
    end
  end

  // Load and commit helpers
  task automatic start_load(input int b, input int k, input bit expect_err = 0);
    if (!expect_err) begin
      load_image = k;
      load_beats_read = 0;
      load_bursts = 0;
    end
    reg_write(REG_LOAD_ADDR_LO, image_addr(k) & 32'hFFFF_FFFF);
    reg_write(REG_LOAD_ADDR_HI, 32'(image_addr(k) >> 32));
    reg_write(REG_LOAD_CTRL, 32'h2 | 32'(b), expect_err);
  endtask

  task automatic wait_irq_bit(input int bit_index, input int limit);
    logic [31:0] st;
    int n;
    n = 0;
    do begin
      reg_read(REG_IRQ_STATUS, st);
      n++;
    end while (!st[bit_index] && n < limit);
    if (!st[bit_index]) fail($sformatf("interrupt bit %0d never set", bit_index));
    reg_write(REG_IRQ_STATUS, 32'(1) << bit_index);
  endtask

  task automatic load_bank(input int b, input int k);
    start_load(b, k);
    wait_irq_bit(IRQ_LOAD_DONE, 5000);
    bank_image[b] = k;
    check_tables(b, k);
    if (load_beats_read != image_beats(k))
      fail($sformatf(
           "image %0d of %0d beats loaded with %0d beats read", k, image_beats(k), load_beats_read
           ));
    $display("tb_ctrl: [%0d] bank %0d loaded with image %0d", cycle, b, k);
  endtask

  // Count BANK_STATUS reads sampled in the cycle in which the loader reports its end
  int load_done_reads;
  int load_fail_reads;

  always @(posedge clk) begin
    if (psel && penable && !pready && !pwrite && paddr == REG_BANK_STATUS) begin
      if (u_cfg.load_done) load_done_reads++;
      if (u_cfg.load_fail) load_fail_reads++;
    end
  end

  // Poll BANK_STATUS through good and bad loads until reads land in the loader's last cycle
  task automatic load_status_edges(input int b, input int k);
    logic [31:0] st;
    int attempt;
    load_done_reads = 0;
    load_fail_reads = 0;
    attempt = 0;
    while ((load_done_reads == 0 || load_fail_reads == 0) && attempt < 64) begin
      bit bad;
      int polls;
      bad = attempt % 2 == 1;
      make_image(k, bad);
      wait_cycles(urand(4));
      start_load(b, k);
      polls = 0;
      do begin
        reg_read(REG_BANK_STATUS, st);
        polls++;
        if (st[4*b+:3] == BANK_LOADING && !st[12])
          fail($sformatf("BANK_STATUS %h: LOAD_BUSY 0 while bank %0d is LOADING", st, b));
      end while (st[4*b+:3] == BANK_LOADING && polls < 5000);

      // Check the end of the load
      if (st[4*b+:3] != (bad ? BANK_FREE : BANK_READY) || st[12] || st[15:14] != (bad ? 2'd3 : 2'd0))
        fail($sformatf("BANK_STATUS %h after a %s load of bank %0d", st, bad ? "bad" : "good", b));
      wait_irq_bit(bad ? IRQ_LOAD_ERR : IRQ_LOAD_DONE, 10);
      if (!bad) begin
        bank_image[b] = k;
        check_tables(b, k);
      end
      attempt++;
    end
    $display(
        "tb_ctrl: [%0d] %0d loads polled, %0d reads in a LOAD_DONE cycle, %0d in a LOAD_ERR cycle",
        cycle, attempt, load_done_reads, load_fail_reads);
    if (load_done_reads == 0 || load_fail_reads == 0)
      fail("no BANK_STATUS read landed in the loader's last cycle of a good and of a bad load");
  endtask

  task automatic commit(input int b, input bit wait_done = 1);
    commits_accepted++;
    bank_of_epoch[commits_accepted] = b;
    reg_write(REG_COMMIT, 32'(b));
    if (wait_done) begin
      wait_irq_bit(IRQ_COMMIT_DONE, 20000);
      commits_done = commits_accepted;
      $display("tb_ctrl: [%0d] epoch %0d active on bank %0d", cycle, commits_done, b);
    end
  endtask

  task automatic setup_ring(input int log2_size);
    ring_log2 = log2_size;
    reg_write(REG_RING_BASE_LO, RING_ADDR & 32'hFFFF_FFFF);
    reg_write(REG_RING_BASE_HI, 32'(RING_ADDR >> 32));
    reg_write(REG_RING_SIZE, 32'(log2_size));
  endtask

  task automatic reset_state();
    packet_q.delete();
    order_q.delete();
    dp_q.delete();
    expect_q.delete();
    jobs.delete();
    bank_of_epoch.delete();
    next_seq = 0;
    commits_accepted = 0;
    commits_done = 0;
    last_epoch = 0;
    tail = 0;
    ingest_hold = 0;
  endtask

  task automatic bring_up(input int log2_size);
    setup_ring(log2_size);
    load_bank(0, 0);
    commit(0);
    reg_write(REG_CTRL, 32'h1);
  endtask

  task automatic send(input int n);
    repeat (n) packet_q.push_back(any_packet());
  endtask

  // Tracking registers, written and read back, and their copy in the control word
  sdw_track_param_t track_regs;

  task automatic expect_track_registers();
    expect_reg(REG_TRACK_CTRL, {8'h00, track_regs.beta, track_regs.alpha, 7'h00, track_regs.enable
               });
    expect_reg(REG_TRACK_GATE, 32'(track_regs.gate));
    expect_reg(REG_TRACK_MISSES, 32'(track_regs.misses));
    expect_reg(REG_TRACK_TIMEOUT, track_regs.timeout);
    expect_reg(REG_TRACK_DT_MIN, 32'(track_regs.dt_min));
    expect_reg(REG_TRACK_HORIZON, 32'(track_regs.horizon));
    if (cfg_sched_ctrl.track != track_regs)
      fail($sformatf(
           "track parameters to the job table %h, expected %h", cfg_sched_ctrl.track, track_regs));
  endtask

  task automatic write_track_registers(input logic [5:0][31:0] value);
    reg_write(REG_TRACK_CTRL, value[0]);
    reg_write(REG_TRACK_GATE, value[1]);
    reg_write(REG_TRACK_MISSES, value[2]);
    reg_write(REG_TRACK_TIMEOUT, value[3]);
    reg_write(REG_TRACK_DT_MIN, value[4]);
    reg_write(REG_TRACK_HORIZON, value[5]);
    track_regs.enable = value[0][0];
    track_regs.alpha = value[0][15:8];
    track_regs.beta = value[0][23:16];
    track_regs.gate = value[1][15:0];
    track_regs.misses = value[2][3:0];
    track_regs.timeout = value[3];
    track_regs.dt_min = value[4][23:0];
    track_regs.horizon = value[5][23:0];
    expect_track_registers();
  endtask

  task automatic random_track_registers();
    logic [5:0][31:0] value;
    for (int r = 0; r < 6; r++)
      value[r] = {16'(track_rand(32'h1_0000)), 16'(track_rand(32'h1_0000))};
    write_track_registers(value);
  endtask

  task automatic check_track_registers();
    logic [31:0] rd;
    bit err;

    // Reset values
    track_regs = '{
        enable: 1'b0,
        alpha: 8'h40,
        beta: 8'h10,
        gate: 16'h1000,
        misses: 4'd3,
        timeout: 32'h001E_8480,
        dt_min: 24'h00_2710,
        horizon: 24'h0F_4240
    };
    expect_track_registers();

    // Every bit set, of which only the fields stay
    write_track_registers({6{32'hFFFF_FFFF}});
    expect_reg(REG_TRACK_CTRL, 32'h00FF_FF01);
    expect_reg(REG_TRACK_MISSES, 32'h0000_000F);
    expect_reg(REG_TRACK_HORIZON, 32'h00FF_FFFF);

    // A partial write is refused and changes nothing
    apb(1'b1, REG_TRACK_GATE, 32'h0, rd, err, 4'h3);
    if (!err) fail("partial write of TRACK_GATE accepted");
    expect_track_registers();
    random_track_registers();
    $display("tb_ctrl: [%0d] tracking registers checked", cycle);
  endtask

  // SPREAD_GAIN, written and read back, and its copy in the control word
  localparam logic [15:0] SPREAD_GAIN_RESET = 16'h01A0;

  task automatic write_spread_gain(input logic [31:0] value);
    reg_write(REG_SPREAD_GAIN, value);
    expect_spread_gain(value[15:0]);
  endtask

  task automatic expect_spread_gain(input logic [15:0] value);
    expect_reg(REG_SPREAD_GAIN, 32'(value));
    if (cfg_sched_ctrl.param.spread_gain != value)
      fail($sformatf(
           "SPREAD_GAIN to the job table %h, expected %h", cfg_sched_ctrl.param.spread_gain, value
           ));
  endtask

  task automatic check_spread_gain();
    logic [31:0] rd;
    bit err;
    expect_spread_gain(SPREAD_GAIN_RESET);
    write_spread_gain(32'hFFFF_FFFF);
    apb(1'b1, REG_SPREAD_GAIN, 32'h0, rd, err, 4'h3);
    if (!err) fail("partial write of SPREAD_GAIN accepted");
    expect_spread_gain(16'hFFFF);
    write_spread_gain({16'(urand(32'h1_0000)), 16'(urand(32'h1_0000))});
    $display("tb_ctrl: [%0d] SPREAD_GAIN checked", cycle);
  endtask

  // Cases
  task automatic case_load_commit_epoch();
    int image;
    bring_up(4);
    load_bank(1, 1);
    image = 2;
    for (int round = 0; round < 12; round++) begin
      int b;
      b = (round % 2 == 0) ? 1 : 0;
      send(3 + urand(4));
      wait_cycles(urand(400));
      consume();
      commit(b);
      // The old bank drains, then takes the next image
      run_until_quiet(4000);
      load_bank(1 - b, image);
      image++;
    end
    send(8);
    run_until_quiet(4000);
  endtask

  task automatic case_commit_refused();
    logic [31:0] st;
    setup_ring(4);
    // Commit of a FREE bank
    reg_write(REG_COMMIT, 32'h0, 1);
    wait_irq_bit(IRQ_COMMIT_ERR, 10);
    expect_reg(REG_EPOCH, 0);
    load_bank(0, 0);
    commit(0);
    // Commit of the ACTIVE bank
    reg_write(REG_COMMIT, 32'h0, 1);
    wait_irq_bit(IRQ_COMMIT_ERR, 10);
    // Commit of a LOADING bank whose load fails
    make_image(5, 1);
    start_load(1, 5);
    reg_write(REG_COMMIT, 32'h1);
    wait_irq_bit(IRQ_LOAD_ERR, 5000);
    wait_irq_bit(IRQ_COMMIT_ERR, 10);
    expect_reg(REG_BANK_STATUS, 32'h0000_C003, 32'h0000_C477);
    // Commit during a load waits for it
    start_load(1, 1);
    commits_accepted++;
    bank_of_epoch[commits_accepted] = 1;
    reg_write(REG_COMMIT, 32'h1);
    reg_write(REG_COMMIT, 32'h1, 1);
    wait_irq_bit(IRQ_COMMIT_ERR, 10);
    wait_irq_bit(IRQ_LOAD_DONE, 5000);
    bank_image[1] = 1;
    wait_irq_bit(IRQ_COMMIT_DONE, 100);
    commits_done = commits_accepted;
    expect_reg(REG_EPOCH, 2);
    reg_read(REG_BANK_STATUS, st);
    if (st[2:0] != BANK_FREE || st[6:4] != BANK_ACTIVE || st[9] != 1'b1)
      fail($sformatf("bank status %h after the waiting commit", st));
    // Bus error during a load
    u_mem.read_errors_to_inject = 1;
    start_load(0, 2);
    wait_irq_bit(IRQ_LOAD_ERR, 5000);
    expect_reg(REG_BANK_STATUS, 32'h0000_8000, 32'h0000_C007);
    u_mem.read_errors_to_inject = 0;
    // LOAD_BUSY through the last cycle of good and bad loads
    load_status_edges(0, 6);
    reg_write(REG_CTRL, 32'h1);
    send(6);
    run_until_quiet(3000);
  endtask

  task automatic case_pending_commit_lock();
    logic [31:0] st;
    bring_up(4);
    load_bank(1, 1);
    // A long packet holds the flip back
    packet_q.push_back(random_packet(K_SOLVE, 640));
    wait_cycles(40);
    reg_read(REG_STATUS, st);
    if (!st[2]) fail("long packet is not open");
    commits_accepted++;
    bank_of_epoch[commits_accepted] = 1;
    reg_write(REG_COMMIT, 32'h1);
    reg_read(REG_STATUS, st);
    if (!st[6]) fail("commit hold not raised during the packet");
    // Loading the locked bank is refused
    make_image(2, 0);
    start_load(1, 2, 1);
    wait_irq_bit(IRQ_LOAD_ERR, 10);
    expect_reg(REG_BANK_STATUS, 32'h0000_4000 | (32'(BANK_READY) << 4), 32'h0000_C070);
    expect_reg(REG_EPOCH, 1);
    packet_q.push_back(random_packet(K_ACCUM, 30));
    wait_irq_bit(IRQ_COMMIT_DONE, 20000);
    commits_done = commits_accepted;
    expect_reg(REG_EPOCH, 2);
    check_tables(1, 1);
    run_until_quiet(4000);
    if (jobs[0].bank != 0 || jobs[1].bank != 1)
      fail("the open packet and the next one did not straddle the flip");
  endtask

  task automatic case_ring_full_stall();
    logic [31:0] fe;
    logic [31:0] sc;
    bring_up(2);
    reg_write(REG_RING_WATERMARK, 3);
    send(24);
    wait_cycles(1500);
    expect_reg(REG_IRQ_STATUS, 1, 1);
    // Slow software: read the ring in bursts with long pauses
    for (int i = 0; i < 12; i++) begin
      wait_cycles(1500);
      consume();
    end
    run_until_quiet(4000);
    reg_read(REG_RING_FULL_EVENTS, fe);
    reg_read(REG_RING_STALL_CYCLES, sc);
    $display("ring full events %0d, stall cycles %0d", fe, sc);
    if (fe == 0 || sc == 0) fail("ring never filled");
    if (records_seen != 24) fail($sformatf("%0d records, expected 24", records_seen));

    // Count each record at most once, and each one waits at least a cycle
    if (fe > 24) fail($sformatf("%0d ring full events for 24 records", fe));
    if (sc < fe) fail($sformatf("%0d stall cycles for %0d ring full events", sc, fe));

    // Reset while the writer waits on a full ring
    send(8);
    wait_cycles(3000);
    begin
      logic [31:0] sc_full;
      reg_read(REG_RING_STALL_CYCLES, sc_full);
      if (sc_full <= sc) fail("writer not waiting on the full ring before the reset");
    end
    @(negedge clk);
    rst_n = 1'b0;
    reset_state();
    wait_cycles(5);
    @(negedge clk);
    rst_n = 1'b1;
    while (!rst_sync_n) @(negedge clk);
    $display("tb_ctrl: [%0d] reset while the writer waited", cycle);
    expect_reg(REG_RING_STALL_CYCLES, 0);
    expect_reg(REG_RING_FULL_EVENTS, 0);
    expect_reg(REG_RING_HEAD, 0);

    // Resume after the reset
    bring_up(2);
    send(4);
    run_until_quiet(4000);
  endtask

  task automatic case_tail_refused();
    logic [31:0] head;
    bring_up(3);
    send(5);
    wait_cycles(3000);
    reg_read(REG_RING_HEAD, head);
    reg_write(REG_RING_TAIL, head + 1, 1);
    reg_write(REG_RING_TAIL, 32'hFFFF_FFFF, 1);
    expect_reg(REG_RING_TAIL, 0);
    reg_write(REG_RING_SIZE, 2, 1);
    reg_write(REG_RING_SIZE, 21, 1);
    reg_write(REG_RING_TAIL, 0);
    // Access errors
    reg_write(12'h0FC, 1, 1);
    reg_write(REG_ID, 1, 1);
    reg_write(12'h00A, 1, 1);
    begin
      logic [31:0] rd;
      bit err;
      apb(1'b1, REG_RING_WATERMARK, 32'h5, rd, err, 4'h3);
      if (!err) fail("partial write accepted");
    end
    expect_reg(REG_RING_WATERMARK, 0);
    expect_reg(REG_ID, 32'h5344_5741);
    run_until_quiet(3000);
  endtask

  task automatic case_drop_mode();
    logic [31:0] drops;
    bring_up(2);
    reg_write(REG_IRQ_ENABLE, 32'(1) << IRQ_DROP);
    reg_write(REG_CTRL, 32'h11);
    send(20);
    wait_cycles(6000);
    if (!irq) fail("drop interrupt not raised");
    run_until_quiet(4000, 1);
    reg_read(REG_RING_DROPS, drops);
    $display("records %0d, drops %0d", records_seen, drops);
    if (drops == 0 || int'(drops) != drops_seen || records_seen + drops_seen != 20)
      fail($sformatf("drop count %0d, missing records %0d", drops, drops_seen));
    expect_reg(REG_REC_COUNT, 20);
  endtask

  task automatic case_write_error();
    logic [31:0] st;
    logic [31:0] head;
    bring_up(3);
    reg_write(REG_IRQ_ENABLE, 32'(1) << IRQ_WRITE_ERR);
    u_mem.write_errors_to_inject = 1;
    send(6);
    wait_cycles(3000);
    reg_read(REG_STATUS, st);
    if (!st[7] || !irq) fail("write error not reported");
    reg_read(REG_RING_HEAD, head);
    wait_cycles(500);
    expect_reg(REG_RING_HEAD, head);
    reg_write(REG_IRQ_STATUS, 32'(1) << IRQ_WRITE_ERR);
    run_until_quiet(3000);
    expect_reg(REG_STATUS, 0, 32'h80);
  endtask

  task automatic case_abort_burst();
    logic [31:0] st;
    bring_up(4);
    mem_ready_percent = 15;
    send(8);
    // Abort while a record burst is under way
    while (!m_axi_awvalid) @(posedge clk);
    wait_cycles(2);
    reg_write(REG_ABORT, 1);
    expect_reg(REG_CTRL, 0, 32'h1);
    // Enable again while the aborted jobs still retire
    reg_write(REG_CTRL, 32'h1);
    mem_ready_percent = 70;
    run_until_quiet(5000);
    reg_read(REG_STATUS, st);
    if (st[9]) fail("abort still busy");
    send(6);
    run_until_quiet(3000);

    // Abort after a record retires, with the next job still open at the head
    begin
      logic [31:0] head;
      int polls;
      reg_read(REG_RING_HEAD, head);
      packet_q.push_back(random_packet(K_SOLVE, 30));
      packet_q.push_back(random_packet(K_SOLVE, 900));
      polls = 0;
      do begin
        reg_read(REG_RING_HEAD, st);
        polls++;
      end while (st == head && polls < 2000);
      if (st != head + 1) fail($sformatf("HEAD %0d before the abort, expected %0d", st, head + 1));
      reg_write(REG_ABORT, 1);
      $display("tb_ctrl: [%0d] abort with the open job at the head", cycle);
      reg_write(REG_CTRL, 32'h1);
      run_until_quiet(5000);
    end
  endtask

  task automatic case_drain();
    logic [31:0] st;
    bring_up(4);
    reg_write(REG_IRQ_ENABLE, 32'(1) << IRQ_DRAINED);
    send(9);
    wait_cycles(100);
    reg_write(REG_CTRL, 32'h3);
    run_until_quiet(3000, 0, 1);
    wait_cycles(10);
    reg_read(REG_STATUS, st);
    if (!st[1]) fail("DRAINED not set");
    if (!irq) fail("drained interrupt not raised");
    send(2);
    wait_cycles(400);
    if (order_q.size() != 0) fail("packet granted while draining");
    reg_write(REG_CTRL, 32'h1);
    run_until_quiet(3000);
  endtask

  task automatic case_reset_traffic();
    logic [31:0] rd;
    bit err;
    bring_up(3);
    send(10);
    wait_cycles(1200 + urand(300));
    // Reset in mid-traffic, with an APB transfer in flight
    @(negedge clk);
    rst_n = 1'b0;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = REG_ID;
    reset_state();
    wait_cycles(5);
    @(negedge clk);
    penable = 1'b1;
    rst_n   = 1'b1;
    do @(negedge clk); while (!pready);
    if (prdata != 32'h5344_5741 || pslverr) fail("transfer across reset returned the wrong data");
    @(posedge clk);
    #0.1 psel = 1'b0;
    penable = 1'b0;
    // Setup phase in the first cycle after reset
    @(negedge clk);
    rst_n = 1'b0;
    wait_cycles(3);
    @(negedge clk);
    rst_n = 1'b1;
    while (!(u_rst_sync.sync_q[0] && !rst_sync_n)) @(negedge clk);
    apb(1'b0, REG_EPOCH, 0, rd, err);
    if (rd != 0 || err) fail("first access after reset");
    expect_reg(REG_RING_HEAD, 0);
    expect_reg(REG_BANK_STATUS, 0);
    expect_reg(REG_MIN_COUNT, 32'h100);
    expect_reg(REG_IRQ_STATUS, 0);
    expect_reg(REG_STATUS, 0);
    if (irq) fail("irq high after reset");
    check_track_registers();
    bring_up(3);
    send(8);
    run_until_quiet(3000);
  endtask

  // Abort bursts at random points with random tracking values, each followed by clean traffic
  task automatic case_abort_clears();
    logic [31:0] st;
    bring_up(4);
    for (int round = 0; round < 8; round++) begin
      random_track_registers();
      send(4 + urand(5));
      wait_cycles(100 + urand(700));
      reg_write(REG_ABORT, 1);
      reg_write(REG_CTRL, 32'h1);
      run_until_quiet(5000);

      // Let the settle time end, since the abort may have come after the last job retired
      wait_cycles(80);
      reg_read(REG_STATUS, st);
      if (st[9]) fail("abort still busy");
      send(3);
      run_until_quiet(5000);
    end
    $display("tb_ctrl: %0d ABORTED records, %0d track clears checked", aborted_records,
             track_clears_checked);
    if (aborted_records == 0 || track_clears_checked == 0)
      fail("no ABORTED record or no track clear in the case");
  endtask

  // Reset in mid-traffic with every tracking field set, then check the reset values
  task automatic case_track_reset();
    bring_up(3);
    write_track_registers({6{32'hFFFF_FFFF}});
    write_spread_gain(32'hFFFF_FFFF);
    send(8);
    wait_cycles(600 + urand(600));
    @(negedge clk);
    rst_n = 1'b0;
    reset_state();
    wait_cycles(4);
    @(negedge clk);
    rst_n = 1'b1;
    while (!rst_sync_n) @(negedge clk);
    check_track_registers();
    check_spread_gain();
    bring_up(3);
    send(8);
    run_until_quiet(3000);
  endtask

  task automatic case_random_mix();
    int image;
    bring_up(3);
    load_bank(1, 1);
    image = 2;
    for (int round = 0; round < 8; round++) begin
      send(2 + urand(6));
      random_track_registers();
      write_spread_gain({16'(urand(32'h1_0000)), 16'(urand(32'h1_0000))});
      wait_cycles(urand(600));
      consume();
      if (urand(2) == 1) begin
        logic [31:0] st;
        reg_read(REG_BANK_STATUS, st);
        if (st[2:0] == BANK_READY) commit(0);
        else if (st[6:4] == BANK_READY) commit(1);
      end
      run_until_quiet(5000);
      begin
        logic [31:0] st;
        reg_read(REG_BANK_STATUS, st);
        if (st[2:0] == BANK_FREE) load_bank(0, image);
        else if (st[6:4] == BANK_FREE) load_bank(1, image);
        image++;
      end
    end
  endtask

  // Read every entry of a bank's calibration tables back through the read port
  task automatic read_back_cal(input int b);
    int entries;
    int checked_before;
    entries = image_dual(bank_image[b]) ? CAL_ENTRIES : CAL_POL_ENTRIES;
    checked_before = cal_reads_checked;
    @(posedge clk);
    sweep_bank = b;
    sweep_addr = 0;
    sweep_left = entries;
    while (sweep_left != 0) @(posedge clk);
    wait_cycles(CAL_RD_LAT + 2);
    if (cal_reads_checked - checked_before != entries)
      fail($sformatf(
           "%0d of %0d calibration entries of bank %0d checked",
           cal_reads_checked - checked_before,
           entries,
           b
           ));
    $display("tb_ctrl: [%0d] %0d calibration entries of bank %0d read back", cycle, entries, b);
  endtask

  // Dual-polarized cases
  task automatic case_dual_image_load();
    bring_up(4);
    load_bank(1, N_IMAGES);
    read_back_cal(0);
    read_back_cal(1);
    if (cal_pol1_reads < CAL_POL_ENTRIES) fail("polarization 1 table not read back");
    commit(1);
    send(6);
    run_until_quiet(4000);
    load_bank(0, N_IMAGES + 1);
    read_back_cal(0);
    commit(0);
    send(6);
    run_until_quiet(4000);
    load_bank(1, N_IMAGES + 2);
    read_back_cal(1);

    // The model's dual image
    load_model_images();
    run_until_quiet(4000);
    load_bank(1, MODEL_DUAL_IMAGE);
    read_back_cal(1);
  endtask

  task automatic case_single_image_load();
    // Set the polarization bit of every map byte, which a single bank ignores
    make_image(3, 0);
    for (int i = 0; i < 4; i++) begin
      image_word[3][IMG_MAP_OFS/8+i] |= 64'h1010_1010_1010_1010;
      u_mem.mem[image_addr(3)+AXI_ADDR_W'(IMG_MAP_OFS+8*i)] = image_word[3][IMG_MAP_OFS/8+i];
    end
    // Put a dual image's second half right after the image, which must not be read
    for (int i = IMG_BEATS; i < IMG_DUAL_BEATS; i++)
      u_mem.mem[image_addr(3)+AXI_ADDR_W'(8*i)] = image_word[3][i];
    setup_ring(4);
    load_bank(0, N_IMAGES);
    commit(0);
    reg_write(REG_CTRL, 32'h1);
    load_bank(1, 3);
    if (cfg_all_dual[1] != '0) fail("release 1.0 image gave a bank with polarization bits");
    read_back_cal(1);
    send(4);
    run_until_quiet(4000);
    commit(1);
    send(6);
    run_until_quiet(4000);
    expect_reg(REG_VERSION, SDW_VERSION);
    expect_reg(REG_ID, SDW_ID);

    // The model's release 1.0 image
    load_model_images();
    load_bank(0, MODEL_SINGLE_IMAGE);
    read_back_cal(0);
  endtask

  task automatic case_dual_load_error();
    logic [31:0] st;
    int skipped_bursts;
    setup_ring(4);
    // Bus error in the polarization 1 table
    skipped_bursts = 40 + urand(20);
    u_mem.read_bursts_to_skip = skipped_bursts;
    u_mem.read_errors_to_inject = 1;
    start_load(0, N_IMAGES);
    reg_write(REG_COMMIT, 32'h0);
    wait_irq_bit(IRQ_LOAD_ERR, 5000);
    wait_irq_bit(IRQ_COMMIT_ERR, 10);
    expect_reg(REG_BANK_STATUS, 32'h0000_8000, 32'h0000_C007);
    if (load_bursts <= skipped_bursts)
      fail($sformatf("only %0d bursts before the error", load_bursts));
    $display("tb_ctrl: [%0d] dual load failed, %0d beats requested", cycle, load_beats_read);
    if (load_beats_read <= IMG_BEATS) fail("error burst not in the second half");
    u_mem.read_errors_to_inject = 0;
    u_mem.read_bursts_to_skip   = 0;
    // Bad control word of a dual image: the load stops at the first half
    make_image(N_IMAGES + 3, 1);
    start_load(0, N_IMAGES + 3);
    wait_irq_bit(IRQ_LOAD_ERR, 5000);
    expect_reg(REG_BANK_STATUS, 32'h0000_C000, 32'h0000_C007);
    if (load_beats_read > IMG_BEATS)
      fail($sformatf("%0d beats read for a bad control word", load_beats_read));
    // The same bank loads and runs afterwards
    load_bank(0, N_IMAGES + 1);
    read_back_cal(0);
    commit(0);
    reg_write(REG_CTRL, 32'h1);
    send(6);
    run_until_quiet(4000);
    reg_read(REG_BANK_STATUS, st);
    if (st[2:0] != BANK_ACTIVE) fail($sformatf("bank status %h after the reload", st));
  endtask

  // Load with the read data held, so the first half is requested before the control word returns
  task automatic held_load(input int b, input int k);
    read_hold_cycles = 300 + urand(200);
    read_hold_request++;
    load_bank(b, k);
    $display("tb_ctrl: [%0d] image %0d: %0d beats requested before its control word returned",
             cycle, k, read_hold_beats);
    if (read_hold_beats > IMG_BEATS)
      fail($sformatf("image %0d: %0d beats ahead of its control word", k, read_hold_beats));
  endtask

  task automatic case_slow_read_data();
    int single_image;
    int dual_image;
    bring_up(4);
    single_image = 2;
    dual_image   = N_IMAGES;
    for (int round = 0; round < 6; round++) begin
      int b;
      b = (round % 2 == 0) ? 1 : 0;
      if (round % 2 == 0) begin
        held_load(b, dual_image);
        dual_image++;
      end else begin
        held_load(b, single_image);
        single_image++;
      end
      read_back_cal(b);
      commit(b);
      send(4);
      run_until_quiet(4000);
    end

    // Bad control word of a held dual image: the load stops at the first half
    make_image(N_IMAGES + 3, 1);
    read_hold_cycles = 400;
    read_hold_request++;
    start_load(1, N_IMAGES + 3);
    wait_irq_bit(IRQ_LOAD_ERR, 5000);
    if (load_beats_read > IMG_BEATS)
      fail($sformatf("%0d beats read for a bad control word", load_beats_read));
    held_load(1, N_IMAGES + 4);
    read_back_cal(1);
    commit(1);
    send(6);
    run_until_quiet(4000);
  endtask

  // Count flips between a single and a dual bank taken with jobs in the table
  always @(posedge clk) begin
    if (rst_sync_n && $changed(
            cfg_sched_ctrl.epoch
        ) && $past(
            cfg_sched_ctrl.bank_valid
        ) && $changed(
            cfg_sched_ctrl.dual
        ) && sched_cfg_stat.jobs != 0)
      mode_flips_in_flight++;
  end

  task automatic case_commit_mode_change();
    int single_image;
    int dual_image;
    bring_up(4);
    load_bank(1, N_IMAGES);
    single_image = 1;
    dual_image   = N_IMAGES + 1;
    for (int round = 0; round < 8; round++) begin
      int b;
      b = (round % 2 == 0) ? 1 : 0;
      // Commit behind a burst of packets, so jobs of the old bank are still in the table
      send(4 + urand(4));
      wait_cycles(20 + urand(200));
      commit(b);
      send(2 + urand(3));
      run_until_quiet(5000);
      if (image_dual(bank_image[b])) begin
        load_bank(1 - b, single_image);
        single_image++;
      end else begin
        load_bank(1 - b, dual_image);
        dual_image = N_IMAGES + 1 + (dual_image - N_IMAGES) % 3;
      end
    end
    send(6);
    run_until_quiet(4000);
    $display("tb_ctrl: %0d mode changes with jobs in flight, %0d dual records",
             mode_flips_in_flight, dual_records);
    if (mode_flips_in_flight < 4) fail("too few mode changes with jobs in flight");
    if (dual_records == 0 || dual_records == records_seen) fail("records of one mode only");
  endtask

  task automatic case_record_flags();
    logic [31:0] st;
    setup_ring(4);
    load_bank(0, N_IMAGES + 2);
    commit(0);
    reg_write(REG_CTRL, 32'h1);
    load_bank(1, 4);
    for (int phase = 0; phase < 4; phase++) begin
      // Abort in mid-traffic, then run clean traffic
      send(8);
      wait_cycles(200 + urand(400));
      reg_write(REG_ABORT, 1);
      reg_write(REG_CTRL, 32'h1);
      run_until_quiet(5000);
      reg_read(REG_STATUS, st);
      if (st[9]) fail("abort still busy");
      send(8);
      run_until_quiet(5000);
      if (phase == 1) commit(1);
    end
    $display("tb_ctrl: %0d dual records, %0d aborted, %0d errors, %0d with REF_OUTSIDE",
             dual_records, dual_aborted_records, dual_error_records, ref_outside_records);
    if (dual_aborted_records == 0 || dual_error_records == 0 || ref_outside_records == 0)
      fail("a kind of flagged record never written");
  endtask

  // Main sequence
  initial begin
    string vec_dir;
    model_loaded = 1'b0;
    vec_path = ".";
    errors = 0;
    cycle = 0;
    seed = 1;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("case=%s", case_name)) begin
      case_name = "load_commit_epoch";
      if ($value$plusargs("vec_dir=%s", vec_dir)) begin
        int slash;
        int dot;
        slash = -1;
        dot   = vec_dir.len();
        for (int i = 0; i < vec_dir.len(); i++) if (vec_dir[i] == "/") slash = i;
        for (int i = vec_dir.len() - 1; i > slash; i--) if (vec_dir[i] == ".") dot = i;
        case_name = vec_dir.substr(slash + 1, dot - 1);
        vec_path  = vec_dir;
      end
    end
    rng = seed | 1;
    track_rng = seed ^ 32'h5a5a_0001;
    track_clears_checked = 0;
    track_jobs_checked = 0;
    mem_seed = seed;
    mem_ready_percent = 70;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '1;
    pprot = '0;
    reset_state();
    records_seen = 0;
    load_image = -1;
    load_beats_read = 0;
    load_bursts = 0;
    cal_reads_checked = 0;
    cal_pol1_reads = 0;
    dual_records = 0;
    dual_aborted_records = 0;
    aborted_records = 0;
    dual_error_records = 0;
    ref_outside_records = 0;
    mode_flips_in_flight = 0;
    drops_seen = 0;
    read_hold_cycles = 0;
    read_hold_request = 0;
    read_hold_served = 0;
    read_hold_left = 0;
    read_hold_beats = 0;
    bank_image[0] = 0;
    bank_image[1] = 1;
    for (int k = 0; k < N_IMAGES + N_DUAL_IMAGES; k++) make_image(k, 0);
    $display("tb_ctrl: case %s, seed %0d", case_name, seed);

    wait_cycles(4);
    @(negedge clk);
    rst_n = 1'b1;
    while (!rst_sync_n) @(negedge clk);

    unique case (case_name)
      "load_commit_epoch": case_load_commit_epoch();
      "commit_refused": case_commit_refused();
      "pending_commit_lock": case_pending_commit_lock();
      "ring_full_stall": case_ring_full_stall();
      "tail_refused": case_tail_refused();
      "drop_mode": case_drop_mode();
      "write_error": case_write_error();
      "abort_burst": case_abort_burst();
      "drain": case_drain();
      "reset_traffic": case_reset_traffic();
      "random_mix": case_random_mix();
      "abort_clears": case_abort_clears();
      "track_reset": case_track_reset();
      "dual_image_load": case_dual_image_load();
      "single_image_load": case_single_image_load();
      "dual_load_error": case_dual_load_error();
      "commit_mode_change": case_commit_mode_change();
      "record_flags": case_record_flags();
      "slow_read_data": case_slow_read_data();
      default: begin
        $display("TEST FAILED ctrl %s: unknown case", case_name);
        $fatal(1, "unknown case");
      end
    endcase

    if (order_q.size() != 0) fail($sformatf("%0d jobs never retired", order_q.size()));
    $display("tb_ctrl: %0d records checked, %0d dropped, %0d cycles", records_seen, drops_seen,
             cycle);
    $display(
        "tb_ctrl: %0d track clears checked, %0d job cycles of track and job parameters checked",
        track_clears_checked, track_jobs_checked);
    if (errors != 0) begin
      $display("TEST FAILED ctrl %s: %0d mismatches", case_name, errors);
      $fatal(1, "mismatches");
    end
    $display("TEST PASSED ctrl %s", case_name);
    $finish;
  end

  // Stop a hung run
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED ctrl %s: watchdog after %0d cycles", case_name, cycle);
      $fatal(1, "watchdog");
    end
  end

endmodule
