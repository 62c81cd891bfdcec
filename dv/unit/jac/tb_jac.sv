// Jacobi unit testbench

module tb_jac;
  import sdw_pkg::*;

  localparam int unsigned IN_W = $bits(sdw_jac_in_t);
  localparam int unsigned OUT_W = $bits(sdw_eig_beat_t);
  localparam int unsigned DESC_W = $bits(sdw_job_desc_t);
  localparam int unsigned TAB_W = $bits(sdw_bank_tab_t);
  localparam int unsigned ROW_W = 4096;
  localparam int unsigned WATCHDOG = 8000;
  localparam int unsigned SMALL_N = 8;
  localparam int unsigned GUARD_FRAC = 3;
  localparam int unsigned VEC_FRAC = 22;
  localparam longint unsigned LOG2_GAIN = 64'h7073_69EC;
  localparam int unsigned JOB_LIMIT_N16 = 2920;
  localparam real TRACE_TOL = 1.0 / 16384.0;
  localparam real ORTHO_TOL = 1.0 / 4096.0;

  logic clk;
  logic rst_n;
  logic sched_all_abort;
  logic in_valid;
  sdw_jac_in_t in_beat;
  sdw_job_desc_t [N_JOBS-1:0] desc;
  sdw_bank_tab_t [N_BANKS-1:0] tab;
  logic out_ready;

  logic valid16;
  logic ready16;
  logic out_valid16;
  sdw_eig_beat_t out_beat16;
  logic valid8;
  logic ready8;
  logic out_valid8;
  sdw_eig_beat_t out_beat8;

  logic in_ready;
  logic out_valid;
  sdw_eig_beat_t out_beat;

  // Layout top at N = 8, with a reset of its own and no abort
  logic layout_rst_n;
  logic layout_in_valid;
  logic layout_in_ready;
  logic [MAT_LANES-1:0][MANT_W-1:0] layout_lanes;
  logic [SWEEP_W-1:0] layout_sweeps;
  logic layout_out_valid;
  logic layout_out_ready;
  logic [ELEM_W-1:0] layout_col;
  logic [SWEEP_W-1:0] layout_out_sweeps;
  logic [EIGVAL_W-1:0] layout_eigval;
  logic [SMALL_N-1:0][EIGVEC_W-1:0] layout_vec;
  int unsigned layout_state;
  int unsigned layout_beats;
  bit layout_done;

  logic [IN_W-1:0] in_lines[$];
  logic [OUT_W-1:0] exp_beats[$];
  logic [OUT_W-1:0] got_beats[$];

  string vec_dir;
  string case_name;
  int unsigned seed;
  int unsigned size;
  int unsigned beats_in;
  int unsigned jobs;
  int unsigned drive_state;
  int unsigned ready_state;
  int unsigned job_out;
  int unsigned beat_out;
  int unsigned idle_cycles;
  int unsigned checks_failed;
  bit inputs_done;
  bit no_abort;
  bit reset_seen = 1'b0;

  // Cycle measurement of the job in flight
  longint unsigned cycle;
  longint unsigned last_in_cycle;
  longint unsigned first_valid_cycle;
  int unsigned stall_cycles;
  int unsigned output_stalls;
  int unsigned layout_stalls;
  bit seen_valid;

  sdw_jac #(
      .N(16)
  ) u_dut16 (
      .clk            (clk),
      .rst_n          (rst_n),
      .sched_all_abort(sched_all_abort),
      .ctx_jac_valid  (valid16),
      .jac_ctx_ready  (ready16),
      .ctx_jac_beat   (in_beat),
      .sched_all_desc (desc),
      .cfg_all_tab    (tab),
      .jac_order_valid(out_valid16),
      .order_jac_ready(out_ready && size == 16),
      .jac_order_beat (out_beat16)
  );

  sdw_jac #(
      .N(SMALL_N)
  ) u_dut8 (
      .clk            (clk),
      .rst_n          (rst_n),
      .sched_all_abort(sched_all_abort),
      .ctx_jac_valid  (valid8),
      .jac_ctx_ready  (ready8),
      .ctx_jac_beat   (in_beat),
      .sched_all_desc (desc),
      .cfg_all_tab    (tab),
      .jac_order_valid(out_valid8),
      .order_jac_ready(out_ready && size == SMALL_N),
      .jac_order_beat (out_beat8)
  );

  sdw_jac8_top #(
      .N(SMALL_N)
  ) u_layout (
      .clk       (clk),
      .rst_n     (layout_rst_n),
      .in_valid  (layout_in_valid),
      .in_ready  (layout_in_ready),
      .in_lanes  (layout_lanes),
      .in_sweeps (layout_sweeps),
      .out_valid (layout_out_valid),
      .out_ready (layout_out_ready),
      .out_col   (layout_col),
      .out_sweeps(layout_out_sweeps),
      .out_eigval(layout_eigval),
      .out_vec   (layout_vec)
  );

  assign valid16   = in_valid && size == 16;
  assign valid8    = in_valid && size == SMALL_N;
  assign in_ready  = (size == 16) ? ready16 : ready8;
  assign out_valid = (size == 16) ? out_valid16 : out_valid8;
  assign out_beat  = (size == 16) ? out_beat16 : out_beat8;

  // Run the clock
  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // Step a xorshift generator
  function automatic int unsigned next_rand(inout int unsigned state);
    state = state ^ (state << 13);
    state = state ^ (state >> 17);
    state = state ^ (state << 5);
    return state;
  endfunction

  // Stop the test with a reason
  task automatic fail(input string reason);
    $display("TEST FAILED jac %s: %s", case_name, reason);
    $fatal(1, "TEST FAILED jac %s: %s", case_name, reason);
  endtask

  // Read one packed value a line
  task automatic read_hex(input string name, input int unsigned width,
                          output logic [ROW_W-1:0] rows[$]);
    sdw_tb_pkg::tb_hex_t words[$];
    string problem;
    problem = sdw_tb_pkg::read_hex({vec_dir, "/", name}, width, words);
    if (problem != "") fail(problem);
    rows = {};
    foreach (words[i]) rows.push_back(words[i][ROW_W-1:0]);
  endtask

  // Residual gains of a job
  function automatic real step_gain();
    real gain;
    gain = 1.0;
    for (int i = 1; i <= 22; i++) gain = gain * (1.0 + 2.0 ** (-2.0 * i));
    return gain;
  endfunction

  function automatic real matrix_gain(input int unsigned steps);
    longint unsigned shifts;
    shifts = (longint'(steps) * LOG2_GAIN) >> 32;
    return (step_gain() ** real'(steps)) / (2.0 ** real'(shifts));
  endfunction

  function automatic real vector_gain(input int unsigned steps);
    longint unsigned shifts;
    shifts = (longint'(steps) * LOG2_GAIN) >> 33;
    return $sqrt(step_gain() ** real'(steps)) / (2.0 ** real'(shifts));
  endfunction

  // Input entry (i, j) of job j from its beats
  function automatic real in_entry(input int unsigned job, input int unsigned i,
                                   input int unsigned j);
    int unsigned lo;
    int unsigned hi;
    int unsigned index;
    sdw_jac_in_t beat;
    lo = (i < j) ? i : j;
    hi = (i < j) ? j : i;
    index = size * lo - (lo * (lo - 1)) / 2 + (hi - lo);
    beat = in_lines[job*beats_in+index/MAT_LANES];
    return real'($signed(beat.val[index%MAT_LANES]));
  endfunction

  // Check trace, norm and orthonormality of a finished job
  task automatic check_invariants(input int unsigned job);
    sdw_eig_beat_t beat;
    real gm;
    real gv;
    real trace_in;
    real trace_out;
    real norm_in;
    real norm_out;
    real value;
    real dot;
    real ortho_worst;
    real trace_err;
    real norm_err;
    int unsigned steps;
    beat = got_beats[job*size];
    steps = int'(beat.sweeps) * (size - 1);
    gm = matrix_gain(steps) * (2.0 ** GUARD_FRAC);
    gv = vector_gain(steps) * (2.0 ** VEC_FRAC);
    trace_in = 0.0;
    norm_in = 0.0;
    for (int unsigned i = 0; i < size; i++) begin
      trace_in += in_entry(job, i, i);
      for (int unsigned j = 0; j < size; j++) begin
        value = in_entry(job, i, j);
        norm_in += value * value;
      end
    end
    norm_in   = $sqrt(norm_in);
    trace_out = 0.0;
    norm_out  = 0.0;
    for (int unsigned p = 0; p < size; p++) begin
      beat  = got_beats[job*size+p];
      value = real'(beat.eigval) / gm;
      trace_out += value;
      norm_out += value * value;
    end
    norm_out = $sqrt(norm_out);
    ortho_worst = 0.0;
    for (int unsigned p = 0; p < size; p++) begin
      for (int unsigned q = 0; q < size; q++) begin
        dot = 0.0;
        for (int unsigned e = 0; e < size; e++) begin
          dot += real'($signed(got_beats[job*size+p][e*EIGVEC_W+:EIGVEC_W])) *
              real'($signed(got_beats[job*size+q][e*EIGVEC_W+:EIGVEC_W]));
        end
        dot = dot / (gv * gv) - ((p == q) ? 1.0 : 0.0);
        if (dot < 0.0) dot = -dot;
        if (dot > ortho_worst) ortho_worst = dot;
      end
    end
    trace_err = (trace_in == 0.0) ? ((trace_out == 0.0) ? 0.0 : 1.0) :
        (trace_out - trace_in) / trace_in;
    norm_err = (norm_in == 0.0) ? ((norm_out == 0.0) ? 0.0 : 1.0) : (norm_out - norm_in) / norm_in;
    if (trace_err < 0.0) trace_err = -trace_err;
    if (norm_err < 0.0) norm_err = -norm_err;
    $display("tb_jac: job %0d invariants: trace %.3e, norm %.3e, orthonormality %.3e", job,
             trace_err, norm_err, ortho_worst);
    if (trace_err > TRACE_TOL) begin
      $display("FAIL job %0d trace error %.3e above 2^-14", job, trace_err);
      checks_failed++;
    end
    if (norm_err > TRACE_TOL) begin
      $display("FAIL job %0d Frobenius norm error %.3e above 2^-14", job, norm_err);
      checks_failed++;
    end
    if (ortho_worst > ORTHO_TOL) begin
      $display("FAIL job %0d orthonormality error %.3e above 2^-12", job, ortho_worst);
      checks_failed++;
    end
  endtask

  // Load the case
  initial begin
    logic [ROW_W-1:0] rows[$];
    int fd;
    int slash;
    if (!$value$plusargs("vec_dir=%s", vec_dir)) begin
      case_name = "unknown";
      fail("no +vec_dir");
    end
    slash = -1;
    for (int c = 0; c < vec_dir.len(); c++) if (vec_dir[c] == "/") slash = c;
    case_name = vec_dir.substr(slash + 1, vec_dir.len() - 1);
    for (int c = 0; c < case_name.len(); c++) begin
      if (case_name[c] == ".") begin
        case_name = case_name.substr(0, c - 1);
        break;
      end
    end
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    no_abort = $test$plusargs("no_abort");
    drive_state = seed | 1;
    ready_state = (seed * 7919) | 1;

    fd = $fopen({vec_dir, "/size.txt"}, "r");
    if (fd == 0) fail("cannot open size.txt");
    if ($fscanf(fd, "%d", size) != 1) fail("unparsed size.txt");
    $fclose(fd);
    if (size != 16 && size != SMALL_N) fail($sformatf("unsupported size %0d", size));
    beats_in = (size * (size + 1) / 2 + MAT_LANES - 1) / MAT_LANES;

    read_hex("desc.hex", DESC_W, rows);
    if (rows.size() != N_JOBS) fail("desc.hex needs one line per job entry");
    foreach (rows[r]) desc[r] = rows[r][DESC_W-1:0];
    read_hex("tab.hex", TAB_W, rows);
    if (rows.size() != N_BANKS) fail("tab.hex needs one line per bank");
    foreach (rows[r]) tab[r] = rows[r][TAB_W-1:0];
    read_hex("jac_in.hex", IN_W, rows);
    foreach (rows[r]) in_lines.push_back(rows[r][IN_W-1:0]);
    read_hex("jac_out.hex", OUT_W, rows);
    foreach (rows[r]) exp_beats.push_back(rows[r][OUT_W-1:0]);
    if (in_lines.size() % beats_in != 0) fail("jac_in.hex is not whole jobs");
    jobs = in_lines.size() / beats_in;
    if (exp_beats.size() != jobs * size) fail("jac_out.hex does not match the job count");
    $display("tb_jac: case %s seed %0d size %0d: %0d jobs", case_name, seed, size, jobs);
  end

  // Offer one job, with an abort or a reset part way on request
  task automatic send_job(input int unsigned job);
    int unsigned gap;
    for (int unsigned b = 0; b < beats_in; b++) begin
      gap = next_rand(drive_state) % 8;
      gap = (gap < 5) ? 0 : gap - 4;
      in_valid = 1'b0;
      repeat (gap) @(negedge clk);
      in_beat  = in_lines[job*beats_in+b];
      in_valid = 1'b1;
      while (!in_ready) @(negedge clk);
      if (b == beats_in - 1) last_in_cycle = cycle;
      @(negedge clk);
    end
    in_valid = 1'b0;
  endtask

  // Drive the jobs, interrupting the second by an abort and the third by a reset
  initial begin
    int unsigned wait_cycles;
    // Make reset a real falling edge so the asynchronous reset takes effect at once
    rst_n = 1'b1;
    #0 rst_n = 1'b0;
    sched_all_abort = 1'b0;
    in_valid        = 1'b0;
    in_beat         = '0;
    inputs_done     = 1'b0;
    repeat (4) @(negedge clk);
    // Offer the first beat in the first cycle after reset
    in_beat  = in_lines[0];
    in_valid = 1'b1;
    if (in_ready) fail("input ready during reset");
    rst_n = 1'b1;

    for (int unsigned job = 0; job < jobs; job++) begin
      if (!no_abort && (job == 1 || job == 2)) begin
        // Odd seeds abort while the job is still being loaded
        if (job == 1 && seed[0]) wait_cycles = next_rand(drive_state) % (beats_in + 8);
        else wait_cycles = next_rand(drive_state) % (24 * (size - 1) * 4 + 40);
        $display("tb_jac: job %0d interrupted by %s after %0d cycles", job,
                 (job == 1) ? "abort" : "reset", wait_cycles);
        fork
          send_job(job);
          begin
            repeat (wait_cycles) @(negedge clk);
          end
        join_any
        disable fork;
        in_valid = 1'b0;
        if (job == 1) begin
          sched_all_abort = 1'b1;
          @(negedge clk);
          sched_all_abort = 1'b0;
        end else begin
          rst_n = 1'b0;
          repeat (3) @(negedge clk);
          if (in_ready || out_valid) fail("handshake active during reset");
          rst_n = 1'b1;
        end
        beat_out = 0;
        while (got_beats.size() > job_out * size) void'(got_beats.pop_back());
      end
      while (job_out < job) @(negedge clk);
      send_job(job);
      while (job_out <= job) @(negedge clk);
    end
    inputs_done = 1'b1;
  end

  // Count cycles
  always @(posedge clk) cycle <= cycle + 1;
  initial cycle = 0;

  // Step a random state by value
  function automatic int unsigned step_rand(input int unsigned state);
    int unsigned value;
    value = state ^ (state << 13);
    value = value ^ (value >> 17);
    return value ^ (value << 5);
  endfunction

  // Apply backpressure and check every output beat
  // The state is assigned here rather than passed to next_rand, because with next_rand in this
  // block Verilator 5.052 read ready_state as 0 from the first cycle on and ready never went low.
  always @(negedge clk) begin
    int unsigned   pick;
    int unsigned   steps;
    int unsigned   run_cycles;
    int unsigned   busy;
    sdw_eig_beat_t expect_beat;
    ready_state = step_rand(ready_state);
    pick = ready_state % 16;
    out_ready = pick < 11;
    // Ignore the outputs until reset has been seen, since they start from random state
    if (!rst_n) reset_seen = 1'b1;
    if (reset_seen && rst_n && !sched_all_abort && out_valid) begin
      if (!seen_valid) begin
        seen_valid = 1'b1;
        first_valid_cycle = cycle;
      end
      if (!out_ready) begin
        stall_cycles++;
        output_stalls++;
      end
      if (out_ready) begin
        if (job_out >= jobs) fail("unexpected output beat");
        expect_beat = exp_beats[job_out*size+beat_out];
        if (out_beat !== expect_beat) begin
          $display("tb_jac: job %0d beat %0d got      %h", job_out, beat_out, out_beat);
          $display("tb_jac: job %0d beat %0d expected %h", job_out, beat_out, expect_beat);
          fail($sformatf("job %0d beat %0d differs", job_out, beat_out));
        end
        got_beats.push_back(out_beat);
        beat_out++;
        if (beat_out == size) begin
          steps = int'(expect_beat.sweeps) * (size - 1);
          run_cycles = 24 * steps;
          busy = int'(cycle - last_in_cycle) - stall_cycles;
          $display(
              "tb_jac: job %0d matches (%0d sweeps), first beat %0d cycles after input, busy %0d cycles",
              job_out, expect_beat.sweeps, int'(first_valid_cycle - last_in_cycle), busy);
          if (first_valid_cycle - last_in_cycle != longint'(run_cycles) + 5) begin
            $display("FAIL job %0d first output after %0d cycles, expected %0d", job_out,
                     int'(first_valid_cycle - last_in_cycle), run_cycles + 5);
            checks_failed++;
          end
          if (busy > run_cycles + size + 4) begin
            $display("FAIL job %0d busy %0d cycles above the bound %0d", job_out, busy,
                     run_cycles + size + 4);
            checks_failed++;
          end
          if (size == 16 && expect_beat.sweeps == 4'(SWEEP_MAX) &&
              beats_in + run_cycles + size + 4 > JOB_LIMIT_N16) begin
            $display("FAIL job cycle count above %0d", JOB_LIMIT_N16);
            checks_failed++;
          end
          check_invariants(job_out);
          beat_out = 0;
          stall_cycles = 0;
          seen_valid = 1'b0;
          job_out++;
        end
      end
    end
    if (!rst_n || sched_all_abort) begin
      seen_valid   = 1'b0;
      stall_cycles = 0;
    end
    if (!out_valid || !reset_seen) idle_cycles++;
    else idle_cycles = 0;
  end

  // Run every N = 8 job through the layout top without interruption
  initial begin
    int unsigned gap;
    sdw_jac_in_t beat;
    layout_rst_n    = 1'b1;
    layout_in_valid = 1'b0;
    layout_lanes    = '0;
    layout_sweeps   = '0;
    layout_done     = 1'b0;
    layout_state    = (seed * 104729) | 1;
    #0 layout_rst_n = 1'b0;
    // Offer a beat all through reset, which the top must refuse until it has left reset
    layout_lanes    = '1;
    layout_sweeps   = SWEEP_W'(6);
    layout_in_valid = 1'b1;
    repeat (4) begin
      @(negedge clk);
      if (layout_in_ready) fail("layout top input ready during reset");
    end
    layout_rst_n = 1'b1;
    @(posedge clk);
    if (layout_in_ready) fail("layout top input ready at the edge that leaves reset");
    @(negedge clk);
    layout_in_valid = 1'b0;
    if (size == SMALL_N) begin
      for (int unsigned line = 0; line < in_lines.size(); line++) begin
        gap = next_rand(layout_state) % 4;
        layout_in_valid = 1'b0;
        repeat (gap) @(negedge clk);
        beat            = in_lines[line];
        layout_lanes    = beat.val;
        layout_sweeps   = tab[desc[beat.tag.slot].bank].sweeps;
        layout_in_valid = 1'b1;
        while (!layout_in_ready) @(negedge clk);
        @(negedge clk);
      end
      layout_in_valid = 1'b0;
    end
  end

  always @(negedge clk) begin
    sdw_eig_beat_t expect_beat;
    layout_out_ready = (next_rand(layout_state) % 4) != 0;
    if (layout_rst_n && layout_out_valid && !layout_out_ready && size == SMALL_N) layout_stalls++;
    if (layout_rst_n && layout_out_valid && layout_out_ready && size == SMALL_N) begin
      if (layout_beats >= exp_beats.size()) fail("unexpected layout top beat");
      expect_beat = exp_beats[layout_beats];
      if (layout_col !== expect_beat.col || layout_out_sweeps !== expect_beat.sweeps ||
          layout_eigval !== expect_beat.eigval ||
          layout_vec !== expect_beat.vec[SMALL_N-1:0]) begin
        $display("tb_jac: layout beat %0d got col %0d eigval %h vec %h", layout_beats, layout_col,
                 layout_eigval, layout_vec);
        $display("tb_jac: layout beat %0d expected col %0d eigval %h vec %h", layout_beats,
                 expect_beat.col, expect_beat.eigval, expect_beat.vec[SMALL_N-1:0]);
        fail($sformatf("layout top beat %0d differs", layout_beats));
      end
      layout_beats++;
      if (layout_beats % size == 0) begin
        $display("tb_jac: layout top job %0d matches", layout_beats / size - 1);
      end
    end
    if (size != SMALL_N || layout_beats == exp_beats.size()) layout_done = 1'b1;
  end

  // Finish or time out
  initial begin
    idle_cycles = 0;
    layout_beats = 0;
    job_out = 0;
    beat_out = 0;
    checks_failed = 0;
    stall_cycles = 0;
    output_stalls = 0;
    layout_stalls = 0;
    seen_valid = 1'b0;
    forever begin
      @(negedge clk);
      if (inputs_done && job_out == jobs && layout_done) begin
        if (checks_failed != 0) fail($sformatf("%0d checks failed", checks_failed));
        $display("tb_jac: %0d jobs, %0d beats matched", jobs, jobs * size);
        $display("tb_jac: %0d cycles with an output beat waiting on ready", output_stalls);
        if (size == SMALL_N)
          $display("tb_jac: %0d cycles with a layout top beat waiting on ready", layout_stalls);
        $display("TEST PASSED jac %s", case_name);
        $finish;
      end
      if (idle_cycles > 24 * 15 * SWEEP_MAX + WATCHDOG) fail("watchdog: no output");
    end
  end

endmodule
