// Steer unit testbench

module tb_steer;
  import sdw_pkg::*;

  localparam int unsigned STEER_LAT = 13;
  localparam int unsigned MAX_JOBS = 16;
  localparam int unsigned MAX_POINTS = 4096;
  localparam int unsigned WATCHDOG = 200000;

  logic clk;
  logic rst_n;
  sdw_job_desc_t [N_JOBS-1:0] sched_all_desc;
  sdw_bank_tab_t [N_BANKS-1:0] cfg_all_tab;
  logic search_steer_load;
  sdw_steer_job_t search_steer_job;
  logic search_steer_clear;
  logic [STEER_LANES-1:0] search_steer_valid;
  sdw_steer_req_t [STEER_LANES-1:0] search_steer_req;
  logic [STEER_LANES-1:0] steer_search_valid;
  sdw_steer_vec_t [STEER_LANES-1:0] steer_search_vec;

  sdw_steer_job_t job_list[MAX_JOBS];
  int unsigned point_job[MAX_POINTS];
  sdw_steer_req_t point_list[MAX_POINTS];
  sdw_steer_vec_t expect_list[MAX_POINTS];
  int unsigned lane_point[STEER_LANES][$];
  int unsigned lane_cycle[STEER_LANES][$];
  int unsigned n_jobs;
  int unsigned n_points;
  int unsigned checked;
  int unsigned errors;
  int unsigned cycle = 0;
  int unsigned seed;
  logic [31:0] rng_state;
  string vec_dir;
  string case_name;
  logic clear_mode;

  sdw_steer u_steer (
      .clk               (clk),
      .rst_n             (rst_n),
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

  // Draw from the testbench's own generator
  function automatic logic [31:0] draw();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  // Fail with a reason
  task automatic fail(input string reason);
    $display("TEST FAILED steer %s: %s", case_name, reason);
    $fatal(1, "steer %s failed", case_name);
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
    localparam int unsigned JOB_DESC_W = $bits(sdw_steer_job_t);
    localparam int unsigned VEC_W = $bits(sdw_steer_vec_t);
    int fd;
    int code;
    int unsigned job;
    logic [$bits(sdw_steer_req_t)-1:0] req_word;
    sdw_tb_pkg::tb_hex_t rows[$];

    read_rows("desc.hex", DESC_W, rows);
    if (rows.size() < N_JOBS) fail("short desc.hex");
    for (int i = 0; i < N_JOBS; i++) sched_all_desc[i] = sdw_job_desc_t'(rows[i][DESC_W-1:0]);

    read_rows("tab.hex", TAB_W, rows);
    if (rows.size() < N_BANKS) fail("short tab.hex");
    for (int i = 0; i < N_BANKS; i++) cfg_all_tab[i] = sdw_bank_tab_t'(rows[i][TAB_W-1:0]);

    read_rows("steer_job.hex", JOB_DESC_W, rows);
    if (rows.size() > MAX_JOBS) fail("too many jobs");
    n_jobs = rows.size();
    for (int i = 0; i < n_jobs; i++) job_list[i] = sdw_steer_job_t'(rows[i][JOB_DESC_W-1:0]);

    fd = $fopen({vec_dir, "/steer_req.hex"}, "r");
    if (fd == 0) fail("cannot open steer_req.hex");
    n_points = 0;
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%d %h\n", job, req_word);
      if (code != 2) break;
      if (n_points == MAX_POINTS) fail("too many points");
      if (job >= n_jobs) fail("point of an unknown job");
      point_job[n_points]  = job;
      point_list[n_points] = sdw_steer_req_t'(req_word);
      n_points++;
    end
    $fclose(fd);

    read_rows("steer_vec.hex", VEC_W, rows);
    if (rows.size() < n_points) fail("short steer_vec.hex");
    for (int i = 0; i < n_points; i++) expect_list[i] = sdw_steer_vec_t'(rows[i][VEC_W-1:0]);

    if (n_jobs == 0 || n_points == 0) fail("no jobs or no points");
  endtask

  // Clock and cycle count
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) fail("watchdog");
  end

  // Check every vector against the model and its latency
  always @(posedge clk) begin
    if (rst_n) begin
      for (int lane = 0; lane < STEER_LANES; lane++) begin
        if (steer_search_valid[lane]) begin
          int unsigned index;
          int unsigned sent;
          if (lane_point[lane].size() == 0)
            fail($sformatf("lane %0d: vector with no point in flight", lane));
          index = lane_point[lane].pop_front();
          sent  = lane_cycle[lane].pop_front();
          if (cycle - sent != STEER_LAT) begin
            fail($sformatf(
                 "lane %0d point %0d: latency %0d, expected %0d",
                 lane,
                 index,
                 cycle - sent,
                 STEER_LAT
                 ));
          end
          if (steer_search_vec[lane] !== expect_list[index]) begin
            errors++;
            $display("MISMATCH lane %0d point %0d (job %0d el %0d az %0d)", lane, index,
                     point_job[index], point_list[index].el, point_list[index].az);
            for (int k = 0; k < N_HALF; k++) begin
              $display("  k %0d cos got %0d expected %0d, sin got %0d expected %0d", k,
                       $signed(steer_search_vec[lane].cos_psi[k]),
                       $signed(expect_list[index].cos_psi[k]),
                       $signed(steer_search_vec[lane].sin_psi[k]),
                       $signed(expect_list[index].sin_psi[k]));
            end
            if (errors > 4) fail("too many mismatches");
          end
          checked++;
        end
      end
    end
  end

  // Load a job and send its points on both lanes with random gaps
  task automatic run_job(input int unsigned job, inout int unsigned next);
    int unsigned resend  [$];
    int unsigned dropped;

    @(negedge clk);
    search_steer_load = 1'b1;
    search_steer_job  = job_list[job];
    @(negedge clk);
    search_steer_load = 1'b0;

    dropped = 0;
    while ((next < n_points && point_job[next] == job) || resend.size() != 0) begin

      // Clear the pipeline now and then, and send the dropped points again
      if (clear_mode && draw() % 24 == 0) begin
        search_steer_valid = '0;
        search_steer_clear = 1'b1;
        @(negedge clk);
        search_steer_clear = 1'b0;
        for (int lane = 0; lane < STEER_LANES; lane++) begin
          while (lane_point[lane].size() != 0) begin
            resend.push_back(lane_point[lane].pop_front());
            void'(lane_cycle[lane].pop_front());
            dropped++;
          end
        end
        continue;
      end

      for (int lane = 0; lane < STEER_LANES; lane++) begin
        int unsigned index;
        search_steer_valid[lane] = 1'b0;
        if (draw() % 4 == 0) continue;
        if (resend.size() != 0) begin
          index = resend.pop_front();
        end else if (next < n_points && point_job[next] == job) begin
          index = next;
          next++;
        end else begin
          continue;
        end
        search_steer_valid[lane] = 1'b1;
        search_steer_req[lane]   = point_list[index];
        lane_point[lane].push_back(index);
        lane_cycle[lane].push_back(cycle);
      end
      @(negedge clk);
    end
    search_steer_valid = '0;
    if (clear_mode)
      $display(
          "steer %s: job %0d, %0d points dropped by clears and sent again", case_name, job, dropped
      );

    // Drain before the next load
    while (lane_point[0].size() != 0 || lane_point[1].size() != 0) @(negedge clk);
  endtask

  initial begin
    int unsigned next;

    if (!$value$plusargs("vec_dir=%s", vec_dir)) begin
      $display("TEST FAILED steer: no +vec_dir");
      $fatal(1, "no +vec_dir");
    end
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    case_name = vec_dir.substr(vec_dir.len() - 1, vec_dir.len() - 1);
    for (int i = vec_dir.len() - 1; i >= 0; i--) begin
      if (vec_dir[i] == "/") begin
        case_name = vec_dir.substr(i + 1, vec_dir.len() - 1);
        break;
      end
    end
    clear_mode = case_name.substr(0, 4) == "clear";
    rng_state = seed | 32'h1;
    checked = 0;
    errors = 0;
    search_steer_load = 1'b0;
    search_steer_job = '0;
    search_steer_clear = 1'b0;
    search_steer_valid = '0;
    search_steer_req = '0;

    // Reset and read
    rst_n = 1'b0;
    read_vectors();
    $display("steer %s: %0d jobs, %0d points", case_name, n_jobs, n_points);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // Run every job
    next = 0;
    for (int job = 0; job < n_jobs; job++) begin
      run_job(job, next);
      $display("steer %s: job %0d done, %0d vectors checked", case_name, job, checked);
    end

    if (next != n_points) fail("points left over");
    if (checked != n_points) fail($sformatf("%0d vectors checked of %0d", checked, n_points));
    if (errors != 0) fail($sformatf("%0d mismatches", errors));
    $display("TEST PASSED steer %s: %0d vectors", case_name, checked);
    $finish;
  end

endmodule
