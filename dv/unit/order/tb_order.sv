// Order unit testbench

module tb_order;
  import sdw_pkg::*;

  localparam int unsigned MAX_JOBS = 64;
  localparam int unsigned BUDGET = 100;
  localparam int unsigned WATCHDOG = 100000;
  localparam int DISTURB_EVERY = 4;
  localparam int DISTURB_WINDOW = 70;
  localparam int DISTURB_NONE = 0;
  localparam int DISTURB_ABORT = 1;
  localparam int DISTURB_RESET = 2;

  logic clk;
  logic rst_n;
  logic sched_all_abort;
  logic jac_order_valid;
  logic order_jac_ready;
  sdw_eig_beat_t jac_order_beat;
  sdw_job_desc_t [N_JOBS-1:0] sched_all_desc;
  logic order_search_valid;
  logic search_order_ready;
  sdw_subspace_t order_search_sub;

  sdw_eig_beat_t beat_list[MAX_JOBS*N_ELEM];
  sdw_subspace_t expect_list[MAX_JOBS];
  int unsigned n_beats;
  int unsigned n_jobs;
  int unsigned checked;
  int unsigned cycle;
  int unsigned worst_cycles;
  int unsigned job_cycles;
  logic job_running;
  int unsigned seed;
  logic [31:0] rng_state;
  string vec_dir;
  logic take_ready;
  int disturb_at;
  string case_name;

  sdw_order u_order (
      .clk               (clk),
      .rst_n             (rst_n),
      .sched_all_abort   (sched_all_abort),
      .jac_order_valid   (jac_order_valid),
      .order_jac_ready   (order_jac_ready),
      .jac_order_beat    (jac_order_beat),
      .sched_all_desc    (sched_all_desc),
      .order_search_valid(order_search_valid),
      .search_order_ready(search_order_ready),
      .order_search_sub  (order_search_sub)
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
    $display("TEST FAILED order %s: %s", case_name, reason);
    $fatal(1, "order %s failed", case_name);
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
    localparam int unsigned BEAT_W = $bits(sdw_eig_beat_t);
    localparam int unsigned SUB_W = $bits(sdw_subspace_t);
    sdw_tb_pkg::tb_hex_t rows[$];

    read_rows("desc.hex", DESC_W, rows);
    if (rows.size() < N_JOBS) fail("short desc.hex");
    for (int i = 0; i < N_JOBS; i++) sched_all_desc[i] = sdw_job_desc_t'(rows[i][DESC_W-1:0]);

    read_rows("order_in.hex", BEAT_W, rows);
    if (rows.size() > MAX_JOBS * N_ELEM) fail("too many beats in order_in.hex");
    n_beats = rows.size();
    for (int i = 0; i < n_beats; i++) beat_list[i] = sdw_eig_beat_t'(rows[i][BEAT_W-1:0]);
    if (n_beats == 0 || n_beats % N_ELEM != 0) fail("order_in.hex is not whole jobs");
    n_jobs = n_beats / N_ELEM;

    read_rows("order_out.hex", SUB_W, rows);
    if (rows.size() < n_jobs) fail("short order_out.hex");
    for (int i = 0; i < n_jobs; i++) expect_list[i] = sdw_subspace_t'(rows[i][SUB_W-1:0]);
  endtask

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      fail($sformatf("watchdog after %0d cycles, %0d of %0d payloads", cycle, checked, n_jobs));
    end
  end

  // Drive beats with random gaps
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
    worst_cycles = 0;
    job_cycles = 0;
    job_running = 1'b0;
    rst_n = 1'b0;
    sched_all_abort = 1'b0;
    jac_order_valid = 1'b0;
    jac_order_beat = '0;
    take_ready = 1'b0;
    read_vectors();
    $display("order %s: %0d jobs", case_name, n_jobs);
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

  // Send the beats of one job, cut by an abort or a reset at a given cycle
  task automatic send_job(input int unsigned job, input int at, input int kind, output logic cut);
    int unsigned beat;
    int          elapsed;
    logic        took;
    beat    = 0;
    elapsed = 0;
    cut     = 1'b0;
    forever begin
      if (at >= 0 && elapsed == at && checked == job) begin
        jac_order_valid = 1'b0;
        disturb_at      = elapsed;
        job_running     = 1'b0;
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
      if (beat == N_ELEM && (at < 0 || elapsed > at || checked > job)) begin
        return;
      end
      took = 1'b0;
      if (beat < N_ELEM) begin
        if (!jac_order_valid && (draw() % 4 != 0)) begin
          jac_order_valid = 1'b1;
          jac_order_beat  = beat_list[job*N_ELEM+beat];
        end
        // Let the ready settle after an abort or reset released at this edge
        #1;
        took = jac_order_valid && order_jac_ready;
      end
      @(negedge clk);
      elapsed++;
      if (took) begin
        beat++;
        jac_order_valid = 1'b0;
      end
    end
  endtask

  // Take payloads with random backpressure, never in an abort cycle
  always @(posedge clk) begin
    take_ready <= (draw() % 3) != 0;
  end

  assign search_order_ready = take_ready && !sched_all_abort;

  always @(posedge clk) begin
    if (rst_n && order_search_valid && search_order_ready) begin
      sdw_subspace_t        expected;
      logic signed   [15:0] margin;
      expected = expect_list[checked];
      if (order_search_sub !== expected) begin
        $display("  observed n_src %0d quality %h", order_search_sub.n_src,
                 order_search_sub.quality);
        $display("  expected n_src %0d quality %h", expected.n_src, expected.quality);
        for (int d = 0; d < MAX_SRC; d++) begin
          for (int k = 0; k < N_ELEM; k++) begin
            if (order_search_sub.vec[d][k] !== expected.vec[d][k]) begin
              $display("  vec[%0d][%0d] observed %h expected %h", d, k, order_search_sub.vec[d][k],
                       expected.vec[d][k]);
            end
          end
        end
        fail($sformatf("job %0d payload differs", checked));
      end
      margin = order_search_sub.quality.mdl_margin;
      $display("job %0d: n_src %0d margin %0d", checked, order_search_sub.n_src, margin);
      checked++;
      if (checked == n_jobs) begin
        $display("PASS order %s: %0d payloads, worst %0d cycles", case_name, checked, worst_cycles);
        $display("TEST PASSED order %s", case_name);
        $finish;
      end
    end
  end

  // Measure the cycles from the last beat to the output buffer, without output stalls
  always @(posedge clk) begin
    if (rst_n) begin
      if (jac_order_valid && order_jac_ready && jac_order_beat.last) begin
        job_running = 1'b1;
        job_cycles  = 0;
      end else if (job_running) begin
        if (!(u_order.push_valid_q && !u_order.push_ready)) begin
          job_cycles++;
        end
        if (u_order.push_valid_q && u_order.push_ready) begin
          job_running = 1'b0;
          if (job_cycles > worst_cycles) worst_cycles = job_cycles;
          if (job_cycles > BUDGET) begin
            fail($sformatf("job took %0d cycles, budget %0d", job_cycles, BUDGET));
          end
        end
      end
    end
  end

endmodule
