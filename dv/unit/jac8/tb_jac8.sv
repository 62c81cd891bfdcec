// Layout top reset testbench

module tb_jac8;
  import sdw_pkg::*;

  localparam int unsigned N = 8;
  localparam int unsigned BEATS = (N * (N + 1) / 2 + MAT_LANES - 1) / MAT_LANES;
  // The layout top has no synchronizer and leaves reset on the first rising edge after rst_n rises
  localparam int unsigned LEAVE_EDGE = 1;
  // A beat offered across the end of reset must be taken within this many edges of the release
  localparam int unsigned ACCEPT_EDGES = 8;
  localparam int unsigned WAIT_LIMIT = 20000;

  logic clk;
  logic rst_n;
  logic in_valid;
  logic in_ready;
  logic [MAT_LANES-1:0][MANT_W-1:0] in_lanes;
  logic [SWEEP_W-1:0] in_sweeps;
  logic out_valid;
  logic out_ready;
  logic [ELEM_W-1:0] out_col;
  logic [SWEEP_W-1:0] out_sweeps;
  logic [EIGVAL_W-1:0] out_eigval;
  logic [N-1:0][EIGVEC_W-1:0] out_vec;

  sdw_jac8_top #(
      .N(N)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid),
      .in_ready  (in_ready),
      .in_lanes  (in_lanes),
      .in_sweeps (in_sweeps),
      .out_valid (out_valid),
      .out_ready (out_ready),
      .out_col   (out_col),
      .out_sweeps(out_sweeps),
      .out_eigval(out_eigval),
      .out_vec   (out_vec)
  );

  typedef struct {
    logic [ELEM_W-1:0]          col;
    logic [SWEEP_W-1:0]         sweeps;
    logic [EIGVAL_W-1:0]        eigval;
    logic [N-1:0][EIGVEC_W-1:0] vec;
  } eigpair_t;

  logic [MAT_LANES-1:0][MANT_W-1:0] in_lines[$];
  eigpair_t exp_pairs[$];

  string vec_dir;
  string case_name = "jac8";
  int unsigned seed;
  int unsigned jobs;
  int unsigned sweeps;
  int unsigned ready_state;
  int unsigned drive_state;
  longint unsigned cycle = 0;

  // Output checker state
  int unsigned job_out = 0;
  int unsigned beat_out = 0;
  int unsigned jobs_matched = 0;
  int unsigned beats_checked = 0;
  int unsigned ready_mode = 0;

  // Reset bookkeeping
  int unsigned since_release = 0;
  int unsigned resets = 0;
  int unsigned refused_in_reset = 0;
  // Set by a reset, cleared when the last input beat of the next matrix is taken
  logic expect_quiet = 1'b0;
  realtime reset_fall_time = -1;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  function automatic int unsigned next_rand(inout int unsigned state);
    state = state ^ (state << 13);
    state = state ^ (state >> 17);
    state = state ^ (state << 5);
    return state;
  endfunction

  task automatic fail(input string reason);
    $display("TEST FAILED jac8 %s: %s", case_name, reason);
    $fatal(1, "TEST FAILED jac8 %s: %s", case_name, reason);
  endtask

  // Read the case
  task automatic read_files();
    int fd;
    int got;
    logic [MAT_LANES*MANT_W-1:0] lanes;
    eigpair_t pair;
    logic [N*EIGVEC_W-1:0] vec;
    fd = $fopen({vec_dir, "/jac8.txt"}, "r");
    if (fd == 0) fail("cannot open jac8.txt");
    if ($fscanf(fd, "%d %d %s", jobs, sweeps, case_name) != 3) fail("unparsed jac8.txt");
    $fclose(fd);
    fd = $fopen({vec_dir, "/jac8_in.txt"}, "r");
    if (fd == 0) fail("cannot open jac8_in.txt");
    while ($fscanf(fd, "%h", lanes) == 1) in_lines.push_back(lanes);
    $fclose(fd);
    fd = $fopen({vec_dir, "/jac8_out.txt"}, "r");
    if (fd == 0) fail("cannot open jac8_out.txt");
    forever begin
      got = $fscanf(fd, "%h %h %h %h", pair.col, pair.sweeps, pair.eigval, vec);
      if (got != 4) break;
      pair.vec = vec;
      exp_pairs.push_back(pair);
    end
    $fclose(fd);
    if (in_lines.size() != jobs * BEATS)
      fail($sformatf("%0d input beats for %0d jobs", in_lines.size(), jobs));
    if (exp_pairs.size() != jobs * N)
      fail($sformatf("%0d eigenpairs for %0d jobs", exp_pairs.size(), jobs));
    $display("tb_jac8: %0d jobs of %0d beats at %0d sweeps, seed %0d", jobs, BEATS, sweeps, seed);
  endtask

  // Count the edges since rst_n rose; the edge that makes it LEAVE_EDGE is the one that leaves reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_release <= 0;
    else if (since_release < 1000) since_release <= since_release + 1;
  end

  // Check both ports at the falling edge for the rising edge that follows
  always @(negedge clk) begin
    logic in_reset;
    eigpair_t want;
    in_reset = !rst_n || since_release < LEAVE_EDGE;
    // Skip the falling edge at which the testbench itself asserts reset, because the order of the two
    // processes in that time step is free
    if (in_reset && in_ready !== 1'b0 && $realtime != reset_fall_time)
      fail($sformatf(
           "in_ready %b at cycle %0d, %s",
           in_ready,
           cycle,
           rst_n ? $sformatf(
               "edge %0d after rst_n rose, before the block leaves reset", since_release + 1
           ) : "rst_n low"
           ));
    if (in_reset && in_valid) refused_in_reset++;
    if (in_reset && out_valid === 1'b1 && out_ready)
      fail($sformatf("output beat taken in reset at cycle %0d", cycle));
    if (in_reset && out_valid !== 1'b0 && $realtime != reset_fall_time && $realtime > 0)
      fail($sformatf("out_valid %b in reset at cycle %0d", out_valid, cycle));
    if (!in_reset && expect_quiet && out_valid !== 1'b0)
      fail($sformatf(
           "out_valid %b at cycle %0d, after a reset and before the next matrix was taken",
           out_valid,
           cycle
           ));
    if (!in_reset && out_valid && out_ready) begin
      if (job_out >= jobs) fail($sformatf("output beat with no job sent, cycle %0d", cycle));
      want = exp_pairs[job_out*N+beat_out];
      if (out_col !== want.col || out_sweeps !== want.sweeps || out_eigval !== want.eigval ||
          out_vec !== want.vec) begin
        $display("tb_jac8: job %0d beat %0d got col %0d sweeps %0d eigval %h vec %h", job_out,
                 beat_out, out_col, out_sweeps, out_eigval, out_vec);
        $display("tb_jac8: job %0d beat %0d want col %0d sweeps %0d eigval %h vec %h", job_out,
                 beat_out, want.col, want.sweeps, want.eigval, want.vec);
        fail($sformatf(
             "job %0d eigenpair %0d differs from the model at cycle %0d", job_out, beat_out, cycle
             ));
      end
      beats_checked++;
      beat_out++;
      if (beat_out == N) begin
        $display("tb_jac8: job %0d matches the model at cycle %0d", job_out, cycle);
        beat_out = 0;
        job_out++;
        jobs_matched++;
      end
    end
  end

  // Drive out_ready: random, held high or held low
  always @(posedge clk) begin
    case (ready_mode)
      0: out_ready <= (next_rand(ready_state) % 4) != 0;
      1: out_ready <= 1'b1;
      default: out_ready <= 1'b0;
    endcase
  end

  // Offer one beat from the next edge on and wait for the edge that takes it
  task automatic send_beat(input int unsigned job, input int unsigned beat);
    int unsigned waited;
    in_valid  <= 1'b1;
    in_lanes  <= in_lines[job*BEATS+beat];
    in_sweeps <= SWEEP_W'(sweeps);
    waited = 0;
    forever begin
      @(negedge clk);
      if (in_ready && rst_n && since_release >= LEAVE_EDGE) break;
      if (++waited > WAIT_LIMIT) fail($sformatf("job %0d beat %0d not taken", job, beat));
    end
    @(posedge clk);
    if (beat == BEATS - 1) expect_quiet = 1'b0;
  endtask

  task automatic send_job(input int unsigned job, input int unsigned first = 0,
                          input int unsigned last = BEATS - 1);
    int unsigned gap;
    for (int unsigned beat = first; beat <= last; beat++) begin
      gap = next_rand(drive_state) % 3;
      if (beat != first && gap != 0) begin
        in_valid <= 1'b0;
        repeat (gap) @(posedge clk);
      end
      send_beat(job, beat);
    end
    in_valid <= 1'b0;
  endtask

  task automatic wait_job(input int unsigned job);
    int unsigned waited = 0;
    while (job_out <= job) begin
      @(posedge clk);
      if (++waited > WAIT_LIMIT) fail($sformatf("job %0d never completed", job));
    end
  endtask

  // Offer the first beat of a job, or nothing for a negative job
  task automatic offer_first_beat(input int job);
    if (job >= 0) begin
      in_valid  <= 1'b1;
      in_lanes  <= in_lines[job*BEATS];
      in_sweeps <= SWEEP_W'(sweeps);
    end else begin
      in_valid <= 1'b0;
    end
  endtask

  // Take the first beat of a job that is offered across the end of reset
  task automatic first_beat_after_reset(input int unsigned job);
    int unsigned waited = 0;
    offer_first_beat(int'(job));
    forever begin
      @(negedge clk);
      if (in_ready && rst_n && since_release >= LEAVE_EDGE) break;
      if (rst_n && since_release >= ACCEPT_EDGES)
        fail($sformatf(
             "job %0d beat 0, offered across the end of reset, not taken by edge %0d after rst_n rose",
             job,
             ACCEPT_EDGES
             ));
      if (++waited > WAIT_LIMIT) fail($sformatf("job %0d beat 0 not taken after reset", job));
    end
    $display("tb_jac8: job %0d beat 0 taken at edge %0d after rst_n rose", job, since_release + 1);
    @(posedge clk);
  endtask

  // Send a job whose first beat is offered across the end of reset and wait for its eigenpairs
  task automatic resume_job(input int unsigned job);
    first_beat_after_reset(job);
    send_job(job, 1);
    wait_job(job);
  endtask

  // Power-up reset, offering the first beat of a job throughout when asked
  task automatic power_up_reset(input int unsigned low_cycles, input int next_job);
    rst_n = 1'b1;
    #0 rst_n = 1'b0;
    offer_first_beat(next_job);
    resets++;
    if (next_job >= 0) $display("tb_jac8: power-up reset with a beat offered");
    else $display("tb_jac8: power-up reset");
    repeat (low_cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // Assert reset for some cycles, offering the first beat of a job throughout when asked
  task automatic pulse_reset(input int unsigned low_cycles, input int next_job, input string why);
    @(posedge clk);
    rst_n <= 1'b0;
    offer_first_beat(next_job);
    resets++;
    $display("tb_jac8: reset %0d at cycle %0d, %s", resets, cycle, why);
    repeat (low_cycles) @(posedge clk);
    rst_n <= 1'b1;

    // Drop what was in flight; the next output belongs to the next job sent
    job_out = (next_job >= 0) ? next_job : job_out;
    beat_out = 0;
    expect_quiet = 1'b1;
  endtask

  // Check the matches after CUT jobs were cut by resets, three eigenpairs of a cut job taken
  task automatic check_matched(input int unsigned cut);
    if (jobs_matched != jobs - cut || beats_checked < (jobs - cut) * N + 3)
      fail($sformatf(
           "%0d jobs and %0d eigenpairs matched, %0d and at least %0d expected",
           jobs_matched,
           beats_checked,
           jobs - cut,
           (jobs - cut) * N + 3
           ));
  endtask

  // Report the counts and pass
  task automatic finish_case(input string tail);
    $display(
        "tb_jac8: %0d resets, %0d cycles with a beat refused in reset, %0d jobs and %0d eigenpairs matched%s",
        resets, refused_in_reset, jobs_matched, beats_checked, tail);
    $display("TEST PASSED jac8 %s", case_name);
    $finish;
  endtask

  // Resets after two and four of a matrix's input beats and while eigenpairs come out
  task automatic reset_mid_matrix();
    // Power-up reset, then a whole job
    power_up_reset(4, -1);
    send_job(0);
    wait_job(0);

    // Cut job 1 after two of its five beats, job 2's first beat offered through the reset
    send_job(1, 0, 1);
    pulse_reset(3, 2, "two of job 1's five input beats taken");
    resume_job(2);

    // Cut job 3 at the edge that takes its fourth eigenpair
    ready_mode = 1;
    send_job(3);
    while (beat_out < 3) @(posedge clk);
    do @(negedge clk); while (!out_valid);
    pulse_reset(2, 4, "job 3 eigenpair 3 taken at the edge");
    ready_mode = 0;
    resume_job(4);

    // Cut job 5 after four of its five beats
    send_job(5, 0, 3);
    pulse_reset(4, 6, "four of job 5's five input beats taken");
    first_beat_after_reset(6);
    send_job(6, 1);

    // Assert reset between edges while job 6's first eigenpair waits on a held output
    ready_mode = 2;
    do @(negedge clk); while (out_valid !== 1'b1);
    reset_fall_time = $realtime;
    rst_n = 1'b0;
    offer_first_beat(7);
    resets++;
    $display(
        "tb_jac8: reset %0d at cycle %0d between edges, job 6 eigenpair 0 offered and not taken",
        resets, cycle);
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    job_out = 7;
    beat_out = 0;
    expect_quiet = 1'b1;
    ready_mode = 0;
    resume_job(7);

    // Jobs 1, 3, 5 and 6 were cut, job 3 after three eigenpairs
    check_matched(4);
  endtask

  initial begin
    int unsigned delay;
    if (!$value$plusargs("vec_dir=%s", vec_dir)) fail("no +vec_dir");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    ready_state = seed | 1;
    drive_state = (seed * 7919) | 1;
    read_files();
    if (case_name == "reset_mid_matrix") begin
      reset_mid_matrix();
      finish_case(", no output from a cut matrix");
    end
    if (case_name != "layout_reset") fail("unknown case");

    // Power-up reset with job 0's first beat offered from the start
    power_up_reset(6, 0);
    resume_job(0);

    // Reset while job 1 is in the array, job 2's first beat offered through it
    send_job(1);
    delay = 40 + next_rand(drive_state) % 800;
    repeat (delay) @(posedge clk);
    pulse_reset(4, 2, $sformatf("job 1 in the array for %0d cycles", delay));
    resume_job(2);

    // Reset with job 3's eigenpairs pending on a held output, three of them taken
    ready_mode = 2;
    send_job(3);
    while (!out_valid) @(posedge clk);
    ready_mode = 1;
    while (beat_out < 3) @(posedge clk);
    ready_mode = 2;
    repeat (3) @(posedge clk);
    if (!out_valid) fail("job 3 has no eigenpair pending before the reset");
    ready_mode = 1;
    pulse_reset(3, 4, "job 3 eigenpairs pending, out_ready high through the reset");
    ready_mode = 0;
    resume_job(4);

    // Reset inside job 5's input with nothing offered, then its first beat offered
    // in the first cycle after reset
    send_job(5, 0, 1);
    pulse_reset(5, -1, "two beats of job 5 taken, input idle");
    job_out = 5;
    while (!(rst_n && since_release == LEAVE_EDGE - 1)) @(negedge clk);
    @(posedge clk);
    resume_job(5);

    // One reset of a single cycle, then two jobs back to back
    pulse_reset(1, 6, "single cycle, job 6 offered");
    first_beat_after_reset(6);
    send_job(6, 1);
    send_job(7);
    wait_job(7);

    // Jobs 1 and 3 were cut by resets, job 3 after some of its eigenpairs
    check_matched(2);
    finish_case("");
  end

endmodule
