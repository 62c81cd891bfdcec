// Search and steer unit testbench

module tb_search;
  import sdw_pkg::*;

  localparam int unsigned MAX_JOBS = 64;
  localparam int unsigned MAP_MAX = 1 + 120 * 30;
  localparam int unsigned BUDGET = SEARCH_CYCLES_MAX;
  localparam int unsigned WATCHDOG = 400000;
  localparam int DISTURB_EVERY = 4;
  localparam int DISTURB_WINDOW = SEARCH_CYCLES_MAX;
  localparam int DISTURB_NONE = 0;
  localparam int DISTURB_ABORT = 1;
  localparam int DISTURB_RESET = 2;
  localparam logic [STEER_W-1:0] SMOOTH_CENTRE = STEER_W'(92682);

  logic clk;
  logic rst_n;
  logic sched_all_abort;
  logic order_search_valid;
  logic search_order_ready;
  sdw_subspace_t order_search_sub;
  sdw_job_desc_t [N_JOBS-1:0] sched_all_desc;
  sdw_bank_tab_t [N_BANKS-1:0] cfg_all_tab;
  sdw_bank_tab_t [N_BANKS-1:0] steer_tab;
  logic search_steer_load;
  sdw_steer_job_t search_steer_job;
  logic search_steer_clear;
  logic [STEER_LANES-1:0] search_steer_valid;
  sdw_steer_req_t [STEER_LANES-1:0] search_steer_req;
  logic [STEER_LANES-1:0] steer_search_valid;
  sdw_steer_vec_t [STEER_LANES-1:0] steer_search_vec;
  sdw_steer_vec_t [STEER_LANES-1:0] steer_plain_vec;
  logic stand_in_q;
  logic search_wr_valid;
  logic wr_search_ready;
  sdw_result_t search_wr_result;

  sdw_subspace_t sub_list[MAX_JOBS];
  sdw_result_t expect_list[MAX_JOBS];
  logic [COST_W-1:0] map_list[$];
  int unsigned n_jobs;
  int unsigned checked;
  int unsigned map_pos;
  int unsigned map_checked;
  int unsigned map_partial;
  int unsigned cycle;
  int unsigned start_cycle[MAX_JOBS];
  int unsigned worst_cycles;
  int unsigned windows_seen;
  int unsigned moved_seen;
  logic issuing_seen_q;
  int unsigned rows_of_job[MAX_JOBS];
  int unsigned group_row;
  int unsigned group_step;
  int unsigned map_base;
  int unsigned errors;
  int unsigned seed;
  logic [31:0] rng_state;
  logic result_seen = 1'b0;
  string vec_dir;
  logic take_ready;
  int disturb_at;
  string case_name;

  sdw_steer u_steer (
      .clk               (clk),
      .rst_n             (rst_n),
      .sched_all_desc    (sched_all_desc),
      .cfg_all_tab       (steer_tab),
      .search_steer_load (search_steer_load),
      .search_steer_job  (search_steer_job),
      .search_steer_clear(search_steer_clear),
      .search_steer_valid(search_steer_valid),
      .search_steer_req  (search_steer_req),
      .steer_search_valid(steer_search_valid),
      .steer_search_vec  (steer_plain_vec)
  );

  // Stand in for smoothing-mode steering where the steer table clears the bit. Steer then builds
  // the plain vector from the subarray positions, and the centre and unused lanes are set here.
  always @(posedge clk) begin
    if (search_steer_load) begin
      int unsigned bank;
      bank = int'(sched_all_desc[search_steer_job.slot].bank);
      stand_in_q <= cfg_all_tab[bank].smooth && !steer_tab[bank].smooth;
    end
  end

  always_comb begin
    steer_search_vec = steer_plain_vec;
    if (stand_in_q) begin
      for (int lane = 0; lane < STEER_LANES; lane++) begin
        for (int k = SUB_HALF; k < N_HALF; k++) begin
          steer_search_vec[lane].cos_psi[k] = (k == SUB_CENTRE) ? SMOOTH_CENTRE : '0;
          steer_search_vec[lane].sin_psi[k] = '0;
        end
      end
    end
  end

  sdw_search u_search (
      .clk               (clk),
      .rst_n             (rst_n),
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
      .search_wr_valid   (search_wr_valid),
      .wr_search_ready   (wr_search_ready),
      .search_wr_result  (search_wr_result)
  );

  // Draw from the testbench's own generator
  function automatic logic [31:0] draw();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  // Fail with a reason
  task automatic fail(input string reason);
    $display("TEST FAILED search %s: %s", case_name, reason);
    $fatal(1, "search %s failed", case_name);
  endtask

  // Read one vector file
  task automatic read_rows(input string name, input int unsigned width,
                           output sdw_tb_pkg::tb_hex_t rows[$]);
    string problem;
    problem = sdw_tb_pkg::read_hex({vec_dir, "/", name}, width, rows);
    if (problem != "") fail(problem);
  endtask

  // Read the vector files
  task automatic read_vectors();
    localparam int unsigned DESC_W = $bits(sdw_job_desc_t);
    localparam int unsigned TAB_W = $bits(sdw_bank_tab_t);
    localparam int unsigned SUB_W = $bits(sdw_subspace_t);
    localparam int unsigned RESULT_W = $bits(sdw_result_t);
    sdw_tb_pkg::tb_hex_t rows[$];

    read_rows("desc.hex", DESC_W, rows);
    if (rows.size() < N_JOBS) fail("short desc.hex");
    for (int i = 0; i < N_JOBS; i++) sched_all_desc[i] = sdw_job_desc_t'(rows[i][DESC_W-1:0]);

    read_rows("tab.hex", TAB_W, rows);
    if (rows.size() < N_BANKS) fail("short tab.hex");
    for (int i = 0; i < N_BANKS; i++) cfg_all_tab[i] = sdw_bank_tab_t'(rows[i][TAB_W-1:0]);

    read_rows("steer_tab.hex", TAB_W, rows);
    if (rows.size() < N_BANKS) fail("short steer_tab.hex");
    for (int i = 0; i < N_BANKS; i++) steer_tab[i] = sdw_bank_tab_t'(rows[i][TAB_W-1:0]);

    read_rows("search_in.hex", SUB_W, rows);
    if (rows.size() > MAX_JOBS) fail("too many jobs in search_in.hex");
    n_jobs = rows.size();
    for (int i = 0; i < n_jobs; i++) sub_list[i] = sdw_subspace_t'(rows[i][SUB_W-1:0]);
    if (n_jobs == 0) fail("no jobs in search_in.hex");

    read_rows("search_out.hex", RESULT_W, rows);
    if (rows.size() < n_jobs) fail("short search_out.hex");
    for (int i = 0; i < n_jobs; i++) expect_list[i] = sdw_result_t'(rows[i][RESULT_W-1:0]);

    read_rows("cost_map.hex", COST_W, rows);
    foreach (rows[i]) map_list.push_back(rows[i][COST_W-1:0]);

    // Count the rows each job scans
    for (int i = 0; i < n_jobs; i++) begin
      int unsigned steps;
      steps = int'(cfg_all_tab[sched_all_desc[sub_list[i].tag.slot].bank].el_steps);
      rows_of_job[i] = (steps == 0) ? 1 : (steps > 30) ? 30 : steps;
    end
  endtask

  // Clock and cycle count
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      fail($sformatf("watchdog after %0d cycles, %0d of %0d results", cycle, checked, n_jobs));
    end
  end

  // Compare the coarse cost map as it enters the suppression
  always @(posedge clk) begin
    if (rst_n && u_search.nms_in_valid) begin
      if (u_search.nms_in_zenith) begin
        group_row   = 0;
        group_step  = 0;
        map_base    = map_pos;
        map_partial = 0;
        if (map_list[map_base] != COST_W'(u_search.nms_in_cost[0])) begin
          fail($sformatf(
               "job %0d zenith cost %h, expected %h",
               checked,
               u_search.nms_in_cost[0],
               map_list[map_base]
               ));
        end
        map_partial++;
        group_row = 1;
      end else begin
        int unsigned base;
        base = map_base + 1 + 120 * (group_row - 1) + 2 * group_step;
        for (int c = 0; c < 4; c++) begin
          int unsigned index;
          index = base + (c % 2) + 60 * (c / 2);
          if (map_list[index] != COST_W'(u_search.nms_in_cost[c])) begin
            fail($sformatf(
                 "job %0d cost at row %0d az index %0d is %h, expected %h",
                 checked,
                 group_row,
                 2 * group_step + (c % 2) + 60 * (c / 2),
                 u_search.nms_in_cost[c],
                 map_list[index]
                 ));
          end
          map_partial++;
        end
        if (group_step == 29) begin
          group_step = 0;
          group_row++;
        end else begin
          group_step++;
        end
      end
    end
  end

  // Count the zoom windows and the re-centred ones as they start issuing
  always @(posedge clk) begin
    issuing_seen_q <= rst_n && u_search.u_zoom.issuing_q;
    if (rst_n && u_search.u_zoom.issuing_q && !issuing_seen_q) begin
      windows_seen++;
      if (!u_search.u_zoom.win_fresh_q) moved_seen++;
    end
  end

  // Drive subspaces with random gaps
  initial begin
    if (!$value$plusargs("vec_dir=%s", vec_dir)) vec_dir = ".";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    case_name = vec_dir;
    for (int i = case_name.len() - 1; i >= 0; i--) begin
      if (case_name[i] == "/") begin
        case_name = case_name.substr(i + 1, case_name.len() - 1);
        break;
      end
    end
    for (int i = 0; i < case_name.len(); i++) begin
      if (case_name[i] == ".") begin
        case_name = case_name.substr(0, i - 1);
        break;
      end
    end
    rng_state = seed | 32'h1;
    cycle = 0;
    checked = 0;
    map_pos = 0;
    map_checked = 0;
    map_partial = 0;
    worst_cycles = 0;
    windows_seen = 0;
    moved_seen = 0;
    errors = 0;
    rst_n = 1'b0;
    sched_all_abort = 1'b0;
    order_search_valid = 1'b0;
    order_search_sub = '0;
    take_ready = 1'b0;
    stand_in_q = 1'b0;
    read_vectors();
    $display("search %s: %0d jobs, %0d map costs", case_name, n_jobs, map_list.size());
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    @(negedge clk);
    for (int j = 0; j < n_jobs; j++) begin
      logic cut;
      int   kind;
      kind = (j % DISTURB_EVERY != DISTURB_EVERY - 1) ? DISTURB_NONE :
          ((j / DISTURB_EVERY) % 2 == 0) ? DISTURB_ABORT : DISTURB_RESET;
      if (kind != DISTURB_NONE) begin
        while (checked < j) @(negedge clk);
        send_job(j, int'(draw() % DISTURB_WINDOW), kind, cut);
        if (cut) begin
          $display("job %0d: %s at its cycle %0d, sent again", j,
                   (kind == DISTURB_ABORT) ? "abort" : "reset", disturb_at);
          send_job(j, -1, DISTURB_NONE, cut);
        end
      end else begin
        send_job(j, -1, DISTURB_NONE, cut);
      end
    end
  end

  // Send one subspace, cut by an abort or a reset at a given cycle
  task automatic send_job(input int unsigned job, input int at, input int kind, output logic cut);
    int   elapsed;
    logic sent_one;
    logic took;
    elapsed  = 0;
    sent_one = 1'b0;
    cut      = 1'b0;
    forever begin
      if (at >= 0 && elapsed == at && checked == job) begin
        order_search_valid = 1'b0;
        disturb_at         = elapsed;
        result_seen        = 1'b0;
        if (kind == DISTURB_ABORT) begin
          sched_all_abort = 1'b1;
          @(negedge clk);
          sched_all_abort = 1'b0;
        end else begin
          rst_n = 1'b0;
          repeat (3) @(negedge clk);
          rst_n = 1'b1;
        end
        cut = 1'b1;
        return;
      end
      if (sent_one && (at < 0 || elapsed > at || checked > job)) begin
        return;
      end
      took = 1'b0;
      if (!sent_one) begin
        if (!order_search_valid && (draw() % 4 != 0)) begin
          order_search_valid = 1'b1;
          order_search_sub   = sub_list[job];
        end
        // Let the ready settle after an abort or reset released at this edge
        #1;
        took = order_search_valid && search_order_ready;
      end
      @(negedge clk);
      elapsed++;
      if (took) begin
        sent_one           = 1'b1;
        start_cycle[job]   = cycle - 1;
        order_search_valid = 1'b0;
      end
    end
  endtask

  // Take results with random backpressure
  always @(posedge clk) begin
    take_ready <= (draw() % 3) != 0;
  end

  assign wr_search_ready = take_ready && !sched_all_abort;

  always @(posedge clk) begin
    if (rst_n && search_wr_valid && wr_search_ready) begin
      sdw_result_t expected;
      expected = expect_list[checked];
      if (search_wr_result !== expected) begin
        $display("  observed %h", search_wr_result);
        $display("  expected %h", expected);
        for (int m = 0; m < MAX_SRC; m++) begin
          $display("  peak %0d observed az %0d el %0d cost %h, expected az %0d el %0d cost %h", m,
                   search_wr_result.peak[m].az, search_wr_result.peak[m].el,
                   search_wr_result.peak[m].cost, expected.peak[m].az, expected.peak[m].el,
                   expected.peak[m].cost);
        end
        fail($sformatf("job %0d result differs", checked));
      end
      $display("job %0d: n_src %0d, %0d cycles", checked, search_wr_result.n_src,
               cycle - start_cycle[checked]);
      if (expected.n_src != 0) begin
        map_pos = map_pos + 1 + 120 * rows_of_job[checked];
      end
      map_checked = map_checked + map_partial;
      map_partial = 0;
      checked++;
      result_seen = 1'b0;
    end
  end

  // Measure the budget and finish
  always @(posedge clk) begin
    if (rst_n && search_wr_valid && !u_search.result_valid_q) begin
      fail("result valid without its register");
    end
  end

  initial begin
    wait (rst_n === 1'b1);
    forever begin
      @(posedge clk);
      if (search_wr_valid && !result_seen) begin
        int unsigned taken;
        result_seen = 1'b1;
        taken = cycle - start_cycle[checked];
        $display("job %0d: result valid after %0d cycles", checked, taken);
        if (taken > worst_cycles) worst_cycles = taken;
        if (taken > BUDGET) begin
          fail($sformatf("job %0d took %0d cycles, budget %0d", checked, taken, BUDGET));
        end
      end
      if (checked == n_jobs && n_jobs != 0) begin
        if (map_checked != map_list.size()) begin
          fail($sformatf("%0d map costs compared, %0d expected", map_checked, map_list.size()));
        end
        $display("PASS search %s: %0d results, %0d map costs, worst %0d cycles", case_name,
                 checked, map_checked, worst_cycles);
        $display("search %s: %0d zoom windows, %0d of them re-centred", case_name, windows_seen,
                 moved_seen);
        $display("TEST PASSED search %s", case_name);
        $finish;
      end
    end
  end

endmodule
