// Covariance unit testbench

module tb_cov;
  import sdw_pkg::*;

  localparam int unsigned IN_W = $bits(sdw_cal_smp_t);
  localparam int unsigned BEAT_W = $bits(sdw_cov_beat_t);
  localparam int unsigned END_W = $bits(sdw_end_evt_t);
  localparam int unsigned WATCHDOG = 20000;
  localparam int unsigned ABORT_WAIT_MAX = 40;

  logic clk;
  logic rst_n;
  logic sched_all_abort;
  logic drift_cov_valid;
  logic cov_drift_ready;
  sdw_cal_smp_t drift_cov_smp;
  logic cov_rvt_valid;
  logic rvt_cov_ready;
  sdw_cov_beat_t cov_rvt_beat;
  logic cov_sched_end_valid;
  sdw_end_evt_t cov_sched_end;

  logic [IN_W-1:0] in_lines[$];
  logic [BEAT_W-1:0] exp_beats[$];
  logic [END_W-1:0] exp_ends[$];
  int unsigned abort_lines[$];
  int unsigned pace_lines[$];
  int unsigned hold_after[$];
  int unsigned hold_cycles[$];
  int unsigned hold_left;
  bit paced;

  string vec_dir;
  string case_name;
  int unsigned seed;
  int unsigned drive_state;
  int unsigned ready_state;
  int unsigned beats_seen;
  int unsigned ends_seen;
  int unsigned stall_run;
  int unsigned stall_max;
  int unsigned output_stalls = 0;
  int unsigned refused_samples;
  int unsigned refused_markers;
  bit inputs_done;
  bit no_gaps;
  int unsigned ready_cycle;
  bit full_ready;

  sdw_cov u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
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
    $display("TEST FAILED cov %s: %s", case_name, reason);
    $fatal(1, "TEST FAILED cov %s: %s", case_name, reason);
  endtask

  // Read one packed value a line
  task automatic read_hex(input string name, input int unsigned width,
                          output logic [511:0] rows[$], input bit required = 1'b1);
    sdw_tb_pkg::tb_hex_t words[$];
    string problem;
    problem = sdw_tb_pkg::read_hex({vec_dir, "/", name}, width, words, required);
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
    no_gaps    = $test$plusargs("no_gaps");
    full_ready = $test$plusargs("full_ready");
    drive_state = seed | 1;
    ready_state = (seed * 7919) | 1;

    read_hex("in_smp.hex", IN_W, rows);
    foreach (rows[r]) in_lines.push_back(rows[r][IN_W-1:0]);
    read_hex("out_beat.hex", BEAT_W, rows);
    foreach (rows[r]) exp_beats.push_back(rows[r][BEAT_W-1:0]);
    read_hex("out_end.hex", END_W, rows);
    foreach (rows[r]) exp_ends.push_back(rows[r][END_W-1:0]);
    read_hex("abort.hex", 32, rows);
    foreach (rows[r]) abort_lines.push_back(int'(rows[r][31:0]));
    read_hex("pace.hex", 32, rows, 1'b0);
    foreach (rows[r]) pace_lines.push_back(int'(rows[r][31:0]));
    read_hex("ready_hold.hex", 32, rows, 1'b0);
    foreach (rows[r]) begin
      hold_after.push_back(int'(rows[r][31:16]));
      hold_cycles.push_back(int'(rows[r][15:0]));
    end
    hold_left = 0;
    paced = (pace_lines.size() != 0);
    if (paced && (pace_lines.size() != in_lines.size())) fail("pace.hex must hold one line per input line");
    if (paced) full_ready = 1'b1;    $display("tb_cov: case %s seed %0d: %0d input lines, %0d beats, %0d end events, %0d aborts",
             case_name, seed, in_lines.size(), exp_beats.size(), exp_ends.size(),
             abort_lines.size());
  end

  // Drive the input stream with random gaps and aborts
  initial begin
    int unsigned  line;
    int unsigned  gap;
    int unsigned  cuts;
    int unsigned  beats_due;
    int unsigned  ends_due;
    sdw_cal_smp_t smp;
    rst_n           = 1'b0;
    sched_all_abort = 1'b0;
    drift_cov_valid = 1'b0;
    drift_cov_smp   = '0;
    inputs_done     = 1'b0;
    cuts            = 0;
    beats_due       = 0;
    ends_due        = 0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    for (line = 0; line < in_lines.size(); line++) begin
      // Give an abort after the earlier packets have drained
      if ((abort_lines.size() != 0) && (abort_lines[0] == line)) begin
        void'(abort_lines.pop_front());
        drift_cov_valid = 1'b0;
        while ((beats_seen < beats_due) || (ends_seen < ends_due)) @(negedge clk);
        repeat (next_rand(drive_state) % (ABORT_WAIT_MAX + 1)) @(negedge clk);
        // Every second cut uses a reset in place of the abort pulse
        if (((cuts + seed) % 2) == 0) begin
          sched_all_abort = 1'b1;
          @(negedge clk);
          sched_all_abort = 1'b0;
          $display("tb_cov: abort before input line %0d", line);
        end else begin
          rst_n = 1'b0;
          repeat (3) @(negedge clk);
          rst_n = 1'b1;
          $display("tb_cov: reset before input line %0d", line);
        end
        cuts++;
      end

      // Wait a random gap, then offer the line until taken
      // Alternate bursts without gaps and stretches with random gaps
      gap = next_rand(drive_state) % 8;
      gap = (gap < 5) ? 0 : ((gap == 7) ? next_rand(drive_state) % 24 : gap - 4);
      if (no_gaps || ((((line / 64) + seed) % 2) == 1)) gap = 0;
      if (paced) gap = pace_lines[line];
      drift_cov_valid = 1'b0;
      repeat (gap) @(negedge clk);
      smp             = in_lines[line];
      drift_cov_smp   = smp;
      drift_cov_valid = 1'b1;
      // Sample ready at the clock edge, because it follows the polarization of the offered sample
      do @(posedge clk); while (!cov_drift_ready);
      @(negedge clk);
      if (smp.eop) begin
        ends_due++;
        if (smp.err == ST_OK) beats_due += MAT_BEATS;
      end
    end
    drift_cov_valid = 1'b0;
    inputs_done     = 1'b1;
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
    ready_state = step_rand(ready_state);
    pick = ready_state % 16;
    ready_cycle++;
    rvt_cov_ready = (pick < 11) || full_ready || ((((ready_cycle / 300) + seed) % 3) == 0);

    // Hold ready low once a case's count of matrix beats has been taken
    if (hold_left == 0 && hold_after.size() != 0 && beats_seen == hold_after[0]) begin
      void'(hold_after.pop_front());
      hold_left = hold_cycles.pop_front();
      $display("tb_cov: ready held low for %0d cycles after beat %0d", hold_left, beats_seen);
    end
    if (hold_left != 0) begin
      rvt_cov_ready = 1'b0;
      hold_left--;
    end
    if (!rst_n) begin
      rvt_cov_ready = 1'b0;
    end else begin
      if (cov_rvt_valid && !rvt_cov_ready && !sched_all_abort) output_stalls++;
      if (cov_rvt_valid && rvt_cov_ready && !sched_all_abort) begin
        if (beats_seen >= exp_beats.size()) fail("unexpected matrix beat");
        if (cov_rvt_beat !== exp_beats[beats_seen]) begin
          $display("tb_cov: beat %0d got      %h", beats_seen, cov_rvt_beat);
          $display("tb_cov: beat %0d expected %h", beats_seen, exp_beats[beats_seen]);
          fail($sformatf("matrix beat %0d differs", beats_seen));
        end
        beats_seen++;
        if ((beats_seen % MAT_BEATS) == 0) begin
          $display("tb_cov: matrix %0d matches (exponent %0d)", beats_seen / MAT_BEATS,
                   int'(cov_rvt_beat.exponent));
        end
      end
      if (cov_sched_end_valid) begin
        if (ends_seen >= exp_ends.size()) fail("unexpected end event");
        if (cov_sched_end !== exp_ends[ends_seen]) begin
          $display("tb_cov: end %0d got %h expected %h", ends_seen, cov_sched_end,
                   exp_ends[ends_seen]);
          fail($sformatf("end event %0d differs", ends_seen));
        end
        ends_seen++;
      end
    end
  end

  // Measure input stalls against the stated bubble
  always @(posedge clk) begin
    if (rst_n && !sched_all_abort) begin
      if (drift_cov_valid && !cov_drift_ready) begin
        if (drift_cov_smp.eop) refused_markers++;
        else refused_samples++;
        stall_run++;
        if (stall_run > stall_max) stall_max = stall_run;
      end else begin
        stall_run = 0;
      end
    end
  end

  // Watch for progress and finish
  initial begin
    int unsigned quiet;
    int unsigned last_beats;
    int unsigned last_ends;
    quiet = 0;
    last_beats = 0;
    last_ends = 0;
    forever begin
      @(negedge clk);
      if ((beats_seen != last_beats) || (ends_seen != last_ends) ||
          (drift_cov_valid && cov_drift_ready)) begin
        quiet = 0;
      end else begin
        quiet++;
      end
      last_beats = beats_seen;
      last_ends  = ends_seen;
      if (quiet > WATCHDOG) begin
        fail($sformatf(
             "no progress for %0d cycles (%0d of %0d beats, %0d of %0d events)",
             WATCHDOG,
             beats_seen,
             exp_beats.size(),
             ends_seen,
             exp_ends.size()
             ));
      end
      if (inputs_done && (beats_seen == exp_beats.size()) && (ends_seen == exp_ends.size())) begin
        repeat (200) @(negedge clk);
        if ((beats_seen != exp_beats.size()) || (ends_seen != exp_ends.size())) begin
          fail("extra output after the last expected one");
        end
        $display("tb_cov: longest input stall %0d cycles", stall_max);
        $display("tb_cov: %0d cycles with a matrix beat waiting on ready", output_stalls);
        $display("tb_cov: refused %0d sample cycles and %0d marker cycles", refused_samples,
                 refused_markers);
        if (paced) $display("tb_cov: input paced by the case, so no refusal is allowed");
        if (paced && (refused_samples + refused_markers != 0)) begin
          fail("the paced input was refused");
        end
        $display("TEST PASSED cov %s", case_name);
        $finish;
      end
    end
  end

endmodule
