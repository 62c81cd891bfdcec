// Context store testbench

module tb_ctx;
  import sdw_pkg::*;

  localparam int unsigned TICK_CYCLES = 4;
  localparam int unsigned SWEEP_LOG2 = 16;
  localparam int unsigned BEAT_W = $bits(sdw_mat_beat_t);
  localparam int unsigned JAC_W = $bits(sdw_jac_in_t);
  localparam int unsigned DESC_W = $bits(sdw_job_desc_t);
  localparam int unsigned TAB_W = $bits(sdw_bank_tab_t);
  localparam int unsigned EVT_W = $bits(sdw_ctx_evt_t);
  localparam int unsigned LINE_W = 2048;
  localparam int unsigned QUIET_CYCLES = 300;
  localparam int unsigned WATCHDOG = 20000;
  localparam int unsigned MAX_JOBS = 256;

  typedef enum int unsigned {
    WAIT_BEATS,
    WAIT_LOOKUP,
    WAIT_JAC,
    WAIT_WRITTEN
  } wait_kind_e;

  logic clk;
  // Start high so that the reset at time zero is an edge for the asynchronous resets
  logic rst_n = 1'b1;
  logic sched_all_abort;
  logic rvt_ctx_valid;
  logic ctx_rvt_ready;
  sdw_mat_beat_t rvt_ctx_beat;
  sdw_job_desc_t [N_JOBS-1:0] sched_all_desc;
  sdw_bank_tab_t [N_BANKS-1:0] cfg_all_tab;
  logic cfg_ctx_epoch_wrap;
  logic cfg_ctx_epoch_zero;
  logic ctx_jac_valid;
  logic jac_ctx_ready;
  sdw_jac_in_t ctx_jac_beat;
  logic ctx_sched_evt_valid;
  sdw_ctx_evt_t ctx_sched_evt;

  // Vectors
  sdw_job_desc_t desc_rows[$];
  sdw_mat_beat_t beat_rows[$];
  sdw_jac_in_t jac_rows[$];
  sdw_ctx_evt_t lookup_rows[$];
  sdw_ctx_evt_t written_rows[$];
  string script[$];

  // Progress
  string vec_dir;
  string case_name;
  int unsigned seed;
  int unsigned drive_state;
  int unsigned ready_state;
  int unsigned drive_queue[$];
  bit driving;
  bit drop_drive;
  bit jac_held;
  int unsigned beats_taken[MAX_JOBS];
  bit looked_up[MAX_JOBS];
  bit jac_started[MAX_JOBS];
  bit written[MAX_JOBS];
  int unsigned await_lookup[$];
  int unsigned await_written[$];
  int unsigned jac_seen;
  int unsigned lookups_seen;
  int unsigned writtens_seen;
  int unsigned quiet;
  int unsigned cycle;
  int unsigned job_gap_max;
  int unsigned wait_cycles;
  int unsigned waited_lookups;
  int unsigned output_stalls = 0;
  bit was_waiting;
  int unsigned ctx_writes_expected = 0;

  sdw_ctx #(
      .TICK_CYCLES(TICK_CYCLES),
      .SWEEP_LOG2 (SWEEP_LOG2)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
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

  // Tap the matrix RAM writes
  localparam int unsigned CTX_RAM_W = 256;

  logic [CTX_GROUPS-1:0]                  ctx_ram_write;
  logic [CTX_GROUPS-1:0][CTX_INDEX_W-1:0] ctx_ram_addr;
  logic [CTX_GROUPS-1:0][  CTX_RAM_W-1:0] ctx_ram_wdata;

  for (genvar group = 0; group < CTX_GROUPS; group++) begin : g_ctx_tap
    assign ctx_ram_write[group] = u_dut.u_merge.g_matrix_ram[group].u_matrix_ram.ce &&
        u_dut.u_merge.g_matrix_ram[group].u_matrix_ram.we;
    assign ctx_ram_addr[group] = u_dut.u_merge.g_matrix_ram[group].u_matrix_ram.addr;
    assign ctx_ram_wdata[group] = u_dut.u_merge.g_matrix_ram[group].u_matrix_ram.wdata;
  end

  sdw_tb_ctx_monitor #(
      .RAM_W(CTX_RAM_W),
      .BENCH("ctx")
  ) u_ctx_monitor (
      .clk      (clk),
      .ram_write(ctx_ram_write),
      .ram_addr (ctx_ram_addr),
      .ram_wdata(ctx_ram_wdata)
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
    $display("TEST FAILED ctx %s: %s", case_name, reason);
    $fatal(1, "TEST FAILED ctx %s: %s", case_name, reason);
  endtask

  // Read one packed value a line
  task automatic read_hex(input string name, input int unsigned width,
                          output logic [LINE_W-1:0] rows[$]);
    sdw_tb_pkg::tb_hex_t words[$];
    string problem;
    problem = sdw_tb_pkg::read_hex({vec_dir, "/", name}, width, words);
    if (problem != "") fail(problem);
    rows = {};
    foreach (words[i]) rows.push_back(words[i][LINE_W-1:0]);
  endtask

  // Read the command script
  task automatic read_script();
    int fd;
    string line;
    fd = $fopen({vec_dir, "/script.txt"}, "r");
    if (fd == 0) fail("cannot open script.txt");
    while ($fgets(
        line, fd
    ) > 0) begin
      while ((line.len() > 0) && ((line[line.len()-1] == "\n") || (line[line.len()-1] == " ")))
      line = line.substr(0, line.len() - 2);
      if (line.len() != 0) script.push_back(line);
    end
    $fclose(fd);
  endtask

  // Load the case
  initial begin
    logic [LINE_W-1:0] rows[$];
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
    drive_state = seed | 1;
    ready_state = (seed * 7919) | 1;

    read_hex("desc.hex", DESC_W, rows);
    foreach (rows[r]) desc_rows.push_back(sdw_job_desc_t'(rows[r][DESC_W-1:0]));
    read_hex("tab.hex", TAB_W, rows);
    if (rows.size() != N_BANKS) fail("tab.hex does not hold two banks");
    foreach (rows[r]) cfg_all_tab[r] = sdw_bank_tab_t'(rows[r][TAB_W-1:0]);
    read_hex("rvt_ctx.hex", BEAT_W, rows);
    foreach (rows[r]) beat_rows.push_back(sdw_mat_beat_t'(rows[r][BEAT_W-1:0]));
    read_hex("ctx_jac.hex", JAC_W, rows);
    foreach (rows[r]) jac_rows.push_back(sdw_jac_in_t'(rows[r][JAC_W-1:0]));
    read_hex("evt_lookup.hex", EVT_W, rows);
    foreach (rows[r]) lookup_rows.push_back(sdw_ctx_evt_t'(rows[r][EVT_W-1:0]));
    read_hex("evt_written.hex", EVT_W, rows);
    foreach (rows[r]) written_rows.push_back(sdw_ctx_evt_t'(rows[r][EVT_W-1:0]));
    read_script();
    if (beat_rows.size() != MAT_BEATS * desc_rows.size()) fail("rvt_ctx.hex and desc.hex disagree");
    if (desc_rows.size() > MAX_JOBS) fail("too many jobs");
    $display(
        "tb_ctx: case %s seed %0d: %0d jobs, %0d jac beats, %0d lookups, %0d written, %0d commands",
        case_name, seed, desc_rows.size(), jac_rows.size(), lookup_rows.size(),
        written_rows.size(), script.size());
  end

  // Drive queued jobs with random gaps
  initial begin
    int unsigned job;
    int unsigned gap;
    rvt_ctx_valid = 1'b0;
    rvt_ctx_beat  = '0;
    driving       = 1'b0;
    for (int j = 0; j < N_JOBS; j++) sched_all_desc[j] = '0;
    wait (rst_n);
    forever begin
      @(negedge clk);
      if (drive_queue.size() == 0) continue;
      job                        = drive_queue.pop_front();
      driving                    = 1'b1;
      drop_drive                 = 1'b0;
      sched_all_desc[job%N_JOBS] = desc_rows[job];

      // Leave a gap before half the jobs when the script asks for wide arrival gaps
      if (job_gap_max != 0) begin
        gap = next_rand(drive_state) % (2 * job_gap_max + 2);
        gap = (gap > job_gap_max) ? 0 : gap;
        repeat (gap) begin
          if (drop_drive) break;
          @(negedge clk);
        end
      end
      for (int beat = 0; beat < MAT_BEATS; beat++) begin
        gap = next_rand(drive_state) % 8;
        gap = (gap < 5) ? 0 : gap - 4;
        repeat (gap) begin
          if (drop_drive) break;
          @(negedge clk);
        end
        if (drop_drive) break;
        rvt_ctx_beat  = beat_rows[job*MAT_BEATS+beat];
        rvt_ctx_valid = 1'b1;
        while (!ctx_rvt_ready && !drop_drive) @(negedge clk);
        if (drop_drive) break;
        @(negedge clk);
        beats_taken[job] = beat + 1;
        rvt_ctx_valid = 1'b0;
        if (beat == MAT_BEATS - 1) await_lookup.push_back(job);
      end
      rvt_ctx_valid = 1'b0;
      driving = 1'b0;
    end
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
    int unsigned  pick;
    sdw_ctx_evt_t expected;
    cycle++;
    ready_state = step_rand(ready_state);
    pick = ready_state % 16;
    jac_ctx_ready = !jac_held && ((pick < 10) || ((((cycle / 500) + seed) % 3) == 0));
    if (!rst_n) jac_ctx_ready = 1'b0;
    if (rst_n && ctx_jac_valid && !jac_ctx_ready && !jac_held) output_stalls++;
    quiet++;

    if (rst_n && ctx_jac_valid && jac_ctx_ready) begin
      quiet = 0;
      if (jac_seen >= jac_rows.size()) fail("unexpected jac beat");
      if (ctx_jac_beat !== jac_rows[jac_seen]) begin
        $display("tb_ctx: jac beat %0d got      %h", jac_seen, ctx_jac_beat);
        $display("tb_ctx: jac beat %0d expected %h", jac_seen, jac_rows[jac_seen]);
        fail($sformatf("jac beat %0d differs", jac_seen));
      end
      for (int j = 0; j < desc_rows.size(); j++) begin
        if ((j % N_JOBS) == ctx_jac_beat.tag.slot && (j % 16) == ctx_jac_beat.tag.seq &&
            looked_up[j] && !written[j])
          jac_started[j] = 1'b1;
      end
      jac_seen++;
      if (ctx_jac_beat.last) begin
        $display("tb_ctx: matrix %0d matches (exponent %0d, count %0d, scale %0d)",
                 jac_seen / MAT_BEATS, int'(ctx_jac_beat.exponent), ctx_jac_beat.count,
                 ctx_jac_beat.scale);
      end
    end
    if (ctx_jac_valid) quiet = 0;

    // Count the cycles a lookup waits on a pinned victim
    if (rst_n && u_dut.u_lookup.waiting) begin
      if (!was_waiting) waited_lookups++;
      wait_cycles++;
    end
    was_waiting = rst_n && u_dut.u_lookup.waiting;

    if (rst_n && ctx_sched_evt_valid) begin
      quiet = 0;
      if (ctx_sched_evt.kind == CTX_EVT_LOOKUP) begin
        if (lookups_seen >= lookup_rows.size()) fail("unexpected lookup event");
        expected = lookup_rows[lookups_seen];
        if (ctx_sched_evt !== expected) begin
          $display("tb_ctx: lookup %0d got %h expected %h", lookups_seen, ctx_sched_evt, expected);
          fail($sformatf("lookup event %0d differs", lookups_seen));
        end
        if (await_lookup.size() == 0) fail("lookup event with no job waiting");
        looked_up[await_lookup[0]] = 1'b1;
        await_written.push_back(await_lookup.pop_front());
        lookups_seen++;
      end else begin
        if (writtens_seen >= written_rows.size()) fail("unexpected written event");
        expected = written_rows[writtens_seen];
        if (ctx_sched_evt !== expected) begin
          $display("tb_ctx: written %0d got %h expected %h", writtens_seen, ctx_sched_evt,
                   expected);
          fail($sformatf("written event %0d differs", writtens_seen));
        end
        while ((await_written.size() != 0) && ((await_written[0] % N_JOBS) != ctx_sched_evt.slot))
        void'(await_written.pop_front());
        if (await_written.size() == 0) fail("written event with no job waiting");
        written[await_written.pop_front()] = 1'b1;
        writtens_seen++;
      end
    end
  end

  // Wait until every driven job is finished
  task automatic wait_idle();
    while (drive_queue.size() != 0 || driving) @(negedge clk);
    quiet = 0;
    do @(negedge clk); while (quiet < QUIET_CYCLES);
  endtask

  // Wait for a condition with a watchdog
  task automatic wait_until(input string what, input int unsigned job, input wait_kind_e kind,
                            input int unsigned count);
    int unsigned waited;
    bit done;
    waited = 0;
    do begin
      unique case (kind)
        WAIT_BEATS:  done = beats_taken[job] >= count;
        WAIT_LOOKUP: done = looked_up[job];
        WAIT_JAC:    done = jac_started[job];
        default:     done = written[job];
      endcase
      if (!done) begin
        @(negedge clk);
        waited++;
        if (waited > WATCHDOG) fail($sformatf("no %s of job %0d", what, job));
      end
    end while (!done);
  endtask

  // Run the script
  initial begin
    string word;
    int unsigned job;
    int unsigned count;
    rst_n              = 1'b0;
    sched_all_abort    = 1'b0;
    cfg_ctx_epoch_wrap = 1'b0;
    cfg_ctx_epoch_zero = 1'b0;
    jac_held           = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    foreach (script[c]) begin
      job   = 0;
      count = 0;
      void'($sscanf(script[c], "%s %d %d", word, job, count));
      unique case (word)
        "job": begin
          if (job >= desc_rows.size()) fail({"no such job: ", script[c]});
          drive_queue.push_back(job);
        end
        "wait_beats": begin
          wait_until("beats", job, WAIT_BEATS, count);
          @(negedge clk);
        end
        "wait_lookup":  wait_until("lookup", job, WAIT_LOOKUP, 0);
        "wait_jac": begin
          wait_until("jac beat", job, WAIT_JAC, 0);
          @(negedge clk);
        end
        "wait_written": wait_until("written event", job, WAIT_WRITTEN, 0);
        "abort": begin
          sched_all_abort = 1'b1;
          drive_queue     = {};
          drop_drive      = 1'b1;
          await_lookup    = {};
          @(negedge clk);
          sched_all_abort = 1'b0;

          // Forget a job whose last beat was taken in the abort cycle
          await_lookup = {};
          $display("tb_ctx: abort at cycle %0d", cycle);

          // Skip the rest of a jac stream cut by the abort
          if ((jac_seen % MAT_BEATS) != 0) begin
            $display("tb_ctx: abort cuts the jac stream after %0d beats", jac_seen % MAT_BEATS);
            jac_seen += MAT_BEATS - (jac_seen % MAT_BEATS);
          end
        end
        "reset": begin
          rst_n              = 1'b0;
          cfg_ctx_epoch_zero = 1'b0;
          drive_queue        = {};
          drop_drive         = 1'b1;
          await_lookup       = {};
          repeat (3) @(negedge clk);
          rst_n = 1'b1;
          await_lookup = {};
          $display("tb_ctx: reset at cycle %0d", cycle);

          // Skip the rest of a jac stream cut by the reset
          if ((jac_seen % MAT_BEATS) != 0) begin
            $display("tb_ctx: reset cuts the jac stream after %0d beats", jac_seen % MAT_BEATS);
            jac_seen += MAT_BEATS - (jac_seen % MAT_BEATS);
          end
        end
        "abort_commit", "abort_event": begin
          // Raise abort in the cycle of the job's lookup commit or of its lookup event
          do
          @(negedge clk);
          while (!((word == "abort_commit") ?
                   (u_dut.lookup_commit && u_dut.front_tag_q.slot == JOB_W'(job % N_JOBS)) :
                   (ctx_sched_evt_valid && ctx_sched_evt.kind == CTX_EVT_LOOKUP &&
                    ctx_sched_evt.slot == JOB_W'(job % N_JOBS))));
          sched_all_abort = 1'b1;
          drive_queue     = {};
          drop_drive      = 1'b1;
          @(negedge clk);
          sched_all_abort = 1'b0;
          await_lookup    = {};
          $display("tb_ctx: %s of job %0d at cycle %0d", word, job, cycle);
          if ((jac_seen % MAT_BEATS) != 0) fail("abort on a lookup cuts a jac stream");
        end
        "cycles":       repeat (job) @(negedge clk);
        "gaps": begin
          job_gap_max = job;
          $display("tb_ctx: up to %0d idle cycles before each job", job_gap_max);
        end
        "ctx_writes": begin
          ctx_writes_expected = job;
          u_ctx_monitor.load({vec_dir, "/ctx_writes.hex"}, ctx_writes_expected);
        end
        "jac_hold":     jac_held = 1'b1;
        "jac_free":     jac_held = 1'b0;
        "wrap": begin
          // Epoch 0 stays active for the rest of the script, as after a flip to 0
          cfg_ctx_epoch_wrap = 1'b1;
          cfg_ctx_epoch_zero = 1'b1;
          @(negedge clk);
          cfg_ctx_epoch_wrap = 1'b0;
          $display("tb_ctx: epoch wrap at cycle %0d", cycle);
        end
        "idle":         wait_idle();
        "sweep_idle": begin
          wait_idle();
          $display("tb_ctx: waiting two sweep periods from cycle %0d", cycle);
          repeat ((2 ** (SWEEP_LOG2 + 1)) * TICK_CYCLES + 16) @(negedge clk);
        end
        default:        fail({"unknown command: ", script[c]});
      endcase
    end

    wait_idle();
    if (jac_seen != jac_rows.size())
      fail($sformatf("%0d of %0d jac beats seen", jac_seen, jac_rows.size()));
    if (lookups_seen != lookup_rows.size())
      fail($sformatf("%0d of %0d lookup events seen", lookups_seen, lookup_rows.size()));
    if (writtens_seen != written_rows.size())
      fail($sformatf("%0d of %0d written events seen", writtens_seen, written_rows.size()));
    $display("tb_ctx: %0d jac beats, %0d lookup and %0d written events match", jac_seen,
             lookups_seen, writtens_seen);

    // Check that every context write-back was seen
    if (ctx_writes_expected != 0) begin
      if (u_ctx_monitor.seen != ctx_writes_expected || u_ctx_monitor.got_groups != '0)
        fail($sformatf(
             "%0d of %0d context write-backs seen", u_ctx_monitor.seen, ctx_writes_expected));
      $display("tb_ctx: %0d context write-backs equal the sequential merge", u_ctx_monitor.seen);
    end
    $display("tb_ctx: %0d lookups waited on a pinned victim, %0d cycles in all", waited_lookups,
             wait_cycles);
    $display("tb_ctx: %0d cycles with a jac beat waiting on ready, outside jac holds",
             output_stalls);
    $display("TEST PASSED ctx %s", case_name);
    $finish;
  end

  // Stop a case whose input or output hangs
  initial begin
    int unsigned stalled;
    stalled = 0;
    forever begin
      @(negedge clk);
      if ((rvt_ctx_valid && ctx_rvt_ready) || (quiet == 0) ||
          (!driving && (drive_queue.size() == 0) && !(ctx_jac_valid && !jac_held)))
        stalled = 0;
      else stalled++;
      if (stalled > WATCHDOG) fail($sformatf("no progress for %0d cycles", WATCHDOG));
    end
  end

endmodule
