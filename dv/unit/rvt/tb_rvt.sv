// Real transform testbench

module tb_rvt;
  import sdw_pkg::*;

  localparam int unsigned IN_W = $bits(sdw_cov_beat_t);
  localparam int unsigned OUT_W = $bits(sdw_mat_beat_t);
  localparam int unsigned WATCHDOG = 20000;
  localparam int unsigned ABORT_WAIT_MAX = 40;
  localparam int unsigned NETWORK_CUT = 32'h8000_0000;

  logic clk;
  logic rst_n;
  logic sched_all_abort;
  sdw_job_desc_t [N_JOBS-1:0] sched_all_desc;
  sdw_bank_tab_t [N_BANKS-1:0] cfg_all_tab;
  logic cov_rvt_valid;
  logic rvt_cov_ready;
  sdw_cov_beat_t cov_rvt_beat;
  logic rvt_ctx_valid;
  logic ctx_rvt_ready;
  sdw_mat_beat_t rvt_ctx_beat;

  logic [IN_W-1:0] in_lines[$];
  logic [OUT_W-1:0] exp_beats[$];
  int unsigned abort_lines[$];

  string vec_dir;
  string case_name;
  int unsigned seed;
  int unsigned drive_state;
  int unsigned ready_state;
  int unsigned beats_seen;
  int unsigned skip_to;
  bit skip_pending;
  bit inputs_done;
  bit no_gaps;
  int unsigned ready_cycle;
  int unsigned output_stalls = 0;
  bit full_ready;

  sdw_rvt u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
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
    $display("TEST FAILED rvt %s: %s", case_name, reason);
    $fatal(1, "TEST FAILED rvt %s: %s", case_name, reason);
  endtask

  // Read one packed value a line
  task automatic read_hex(input string name, input int unsigned width,
                          output logic [511:0] rows[$]);
    sdw_tb_pkg::tb_hex_t words[$];
    string problem;
    problem = sdw_tb_pkg::read_hex({vec_dir, "/", name}, width, words);
    if (problem != "") fail(problem);
    rows = {};
    foreach (words[i]) rows.push_back(words[i][511:0]);
  endtask

  // Load the case
  initial begin
    logic [511:0] rows[$];
    int slash;
    if (!$value$plusargs("vec_dir=%s", vec_dir)) begin
      case_name = "unknown";
      fail("no +vec_dir");
    end
    if (!$value$plusargs("case=%s", case_name)) begin
      slash = -1;
      for (int c = 0; c < vec_dir.len(); c++) if (vec_dir[c] == "/") slash = c;
      case_name = vec_dir.substr(slash + 1, vec_dir.len() - 1);
      for (int c = 0; c < case_name.len(); c++) begin
        if (case_name[c] == ".") begin
          case_name = case_name.substr(0, c - 1);
          break;
        end
      end
    end
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    no_gaps     = $test$plusargs("no_gaps");
    full_ready  = $test$plusargs("full_ready");
    drive_state = seed | 1;
    ready_state = (seed * 7919) | 1;

    read_hex("in_beat.hex", IN_W, rows);
    foreach (rows[r]) in_lines.push_back(rows[r][IN_W-1:0]);
    read_hex("out_beat.hex", OUT_W, rows);
    foreach (rows[r]) exp_beats.push_back(rows[r][OUT_W-1:0]);
    read_hex("abort.hex", 32, rows);
    foreach (rows[r]) abort_lines.push_back(int'(rows[r][31:0]));

    // Point every job slot at the normal bank 0 or the smoothing bank 1
    read_hex("slot_smooth.hex", 1, rows);
    if (rows.size() != N_JOBS) fail("slot_smooth.hex needs one line per job slot");
    cfg_all_tab = '0;
    cfg_all_tab[1].smooth = 1'b1;
    sched_all_desc = '0;
    foreach (rows[r]) begin
      sched_all_desc[r].bank = rows[r][0];
      if (rows[r][0]) $display("tb_rvt: job slot %0d solves in smoothing mode", r);
    end
    $display("tb_rvt: case %s seed %0d: %0d input beats, %0d output beats, %0d aborts", case_name,
             seed, in_lines.size(), exp_beats.size(), abort_lines.size());
  end

  // Cut with an abort pulse, or with a reset on every second cut
  task automatic cut(input int unsigned cuts, input string where);
    if (((cuts + seed) % 2) == 0) begin
      sched_all_abort = 1'b1;
      @(negedge clk);
      sched_all_abort = 1'b0;
      $display("tb_rvt: abort %s", where);
    end else begin
      rst_n = 1'b0;
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
      $display("tb_rvt: reset %s", where);
    end
  endtask

  // Drive the input stream with random gaps and aborts
  initial begin
    int unsigned   line;
    int unsigned   gap;
    int unsigned   cuts;
    int unsigned   beats_due;
    int unsigned   net_cut_last;
    int unsigned   net_cut_first;
    bit            net_cut;
    sdw_cov_beat_t beat;
    rst_n           = 1'b0;
    sched_all_abort = 1'b0;
    cov_rvt_valid   = 1'b0;
    cov_rvt_beat    = '0;
    inputs_done     = 1'b0;
    cuts            = 0;
    beats_due       = 0;
    net_cut         = 1'b0;
    skip_pending    = 1'b0;
    skip_to         = 0;
    net_cut_last    = 0;
    net_cut_first   = 0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    for (line = 0; line < in_lines.size(); line++) begin
      // Give an abort after the earlier matrices have drained
      if ((abort_lines.size() != 0) && (abort_lines[0] == line)) begin
        void'(abort_lines.pop_front());
        cov_rvt_valid = 1'b0;
        while (beats_seen < beats_due) @(negedge clk);
        repeat (next_rand(drive_state) % (ABORT_WAIT_MAX + 1)) @(negedge clk);
        cut(cuts, $sformatf("before input line %0d", line));
        cuts++;
      end

      // Mark a matrix that the abort will cut inside the add network
      if ((abort_lines.size() != 0) && (abort_lines[0] == (line | NETWORK_CUT))) begin
        void'(abort_lines.pop_front());
        cov_rvt_valid = 1'b0;
        while (beats_seen < beats_due) @(negedge clk);
        net_cut       = 1'b1;
        net_cut_first = beats_due;
        net_cut_last  = line + MAT_BEATS - 1;
      end

      // Wait a random gap, then offer the beat until taken
      // Alternate bursts without gaps and stretches with random gaps
      gap = next_rand(drive_state) % 8;
      gap = (gap < 5) ? 0 : ((gap == 7) ? next_rand(drive_state) % 24 : gap - 4);
      if (no_gaps || ((((line / 64) + seed) % 2) == 1)) gap = 0;
      cov_rvt_valid = 1'b0;
      repeat (gap) @(negedge clk);
      beat          = in_lines[line];
      cov_rvt_beat  = beat;
      cov_rvt_valid = 1'b1;
      while (!rvt_cov_ready) @(negedge clk);
      @(negedge clk);
      if (beat.last) beats_due += MAT_BEATS;

      // Cut the marked matrix in the network and skip its missing beats
      if (net_cut && (line == net_cut_last)) begin
        net_cut = 1'b0;
        cov_rvt_valid = 1'b0;
        gap = next_rand(drive_state) % (ABORT_WAIT_MAX + 1);
        repeat (gap) @(negedge clk);
        cut(cuts, $sformatf("%0d cycles after input line %0d", gap, line));
        cuts++;
        skip_to = net_cut_first + MAT_BEATS;
        skip_pending = 1'b1;
      end
    end
    cov_rvt_valid = 1'b0;
    inputs_done   = 1'b1;
  end

  // Step a random state by value
  function automatic int unsigned step_rand(input int unsigned state);
    int unsigned value;
    value = state ^ (state << 13);
    value = value ^ (value >> 17);
    return value ^ (value << 5);
  endfunction

  // Apply backpressure and check every output
  // The state is assigned here rather than passed to next_rand, because with next_rand in this
  // block Verilator 5.052 read ready_state as 0 from the first cycle on and ready never went low.
  always @(negedge clk) begin
    int unsigned pick;
    if (skip_pending) begin
      if (beats_seen < skip_to) begin
        $display("tb_rvt: %0d beats of the cut matrix dropped", skip_to - beats_seen);
        beats_seen = skip_to;
      end
      skip_pending = 1'b0;
    end
    ready_state = step_rand(ready_state);
    pick = ready_state % 16;
    ready_cycle++;
    ctx_rvt_ready = (pick < 11) || full_ready || ((((ready_cycle / 300) + seed) % 3) == 0);
    if (rst_n && rvt_ctx_valid && !ctx_rvt_ready && !sched_all_abort) output_stalls++;
    if (!rst_n) begin
      ctx_rvt_ready = 1'b0;
    end else if (rvt_ctx_valid && ctx_rvt_ready && !sched_all_abort) begin
      if (beats_seen >= exp_beats.size()) fail("unexpected output beat");
      if (rvt_ctx_beat !== exp_beats[beats_seen]) begin
        $display("tb_rvt: beat %0d got      %h", beats_seen, rvt_ctx_beat);
        $display("tb_rvt: beat %0d expected %h", beats_seen, exp_beats[beats_seen]);
        fail($sformatf("output beat %0d differs", beats_seen));
      end
      beats_seen++;
      if ((beats_seen % MAT_BEATS) == 0) begin
        $display("tb_rvt: matrix %0d matches (exponent %0d)", beats_seen / MAT_BEATS,
                 int'(rvt_ctx_beat.exponent));
      end
    end
  end

  // Watch for progress and finish
  initial begin
    int unsigned quiet;
    int unsigned last_beats;
    quiet = 0;
    last_beats = 0;
    forever begin
      @(negedge clk);
      if ((beats_seen != last_beats) || (cov_rvt_valid && rvt_cov_ready)) begin
        quiet = 0;
      end else begin
        quiet++;
      end
      last_beats = beats_seen;
      if (quiet > WATCHDOG) begin
        fail($sformatf(
             "no progress for %0d cycles (%0d of %0d beats)", WATCHDOG, beats_seen, exp_beats.size()
             ));
      end
      if (inputs_done && (beats_seen == exp_beats.size())) begin
        repeat (200) @(negedge clk);
        if (beats_seen != exp_beats.size()) fail("extra output after the last expected one");
        $display("tb_rvt: %0d cycles with an output beat waiting on ready", output_stalls);
        $display("TEST PASSED rvt %s", case_name);
        $finish;
      end
    end
  end

endmodule
