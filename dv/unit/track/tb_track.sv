// Track unit testbench

module tb_track;
  import sdw_pkg::*;

  localparam int unsigned TICK_CYCLES = 4;
  localparam int unsigned SWEEP_LOG2 = 16;
  localparam int unsigned SWEEP_CYCLES = (2 ** SWEEP_LOG2) * TICK_CYCLES;
  localparam int unsigned RESULT_W = $bits(sdw_result_t);
  localparam int unsigned DESC_W = $bits(sdw_job_desc_t);
  localparam int unsigned JOB_VIEW_W = $bits(sdw_track_job_t);
  localparam int unsigned OUT_W = $bits(sdw_track_result_t);
  localparam int unsigned UPDATE_LIMIT = 400;
  localparam int unsigned PASS_LIMIT = 4;
  localparam int unsigned DRAIN_TAIL = 8;
  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned MAX_CLEARS = 4;
  localparam int unsigned STALL_LIMIT = 4000;
  localparam int unsigned PROGRESS_EVERY = 50;
  localparam int unsigned SWEEP_MARGIN = 16;

  typedef struct {
    int unsigned record;
    string       kind;
    int unsigned args[$];
    string       line;
  } event_t;

  logic clk;
  // Start high so that the reset at time zero is an edge for the asynchronous resets
  logic rst_n = 1'b1;
  logic sched_all_abort;
  logic search_track_valid;
  logic track_search_ready;
  sdw_result_t search_track_result;
  sdw_job_desc_t [N_JOBS-1:0] sched_all_desc;
  sdw_track_job_t [N_JOBS-1:0] sched_track_job;
  sdw_track_clear_t sched_track_clear;
  logic cfg_track_epoch_wrap;
  logic track_wr_valid;
  logic wr_track_ready;
  sdw_track_result_t track_wr_result;

  // Vectors
  sdw_result_t in_rows[$];
  sdw_job_desc_t desc_rows[$];
  sdw_track_job_t job_rows[$];
  sdw_track_result_t out_rows[$];
  event_t events[$];

  // Progress
  string vec_dir;
  string case_name;
  int unsigned seed;
  int unsigned gap_state;
  int unsigned ready_state;
  int unsigned ready_mode;
  int unsigned cycle;
  int unsigned cycle_limit;
  int unsigned offered;
  int unsigned checked;
  int unsigned dropped;
  bit offering;
  int unsigned offer_record;
  bit taken;
  int unsigned in_unit[$];
  bit done[];
  bit doomed[];
  bit after_abort;
  int unsigned stalled;
  int unsigned segment_start;
  int unsigned longest_segment;
  sdw_track_result_t held_result;
  bit held;

  // Sweep window
  int unsigned sweep_base;
  bit hold_pending;
  int unsigned hold_record;
  int unsigned hold_until;
  bit lead_pending;
  int unsigned lead_record;
  bit lead_shown;
  int unsigned lead_sweep;
  int unsigned sweeps_in_traffic;

  // Cycle counts
  bit measuring;
  bit measure_update;
  int unsigned measure_record;
  int unsigned measure_start;
  int unsigned measure_stalls;
  int unsigned worst_update;
  int unsigned worst_pass;
  int unsigned measured_update;
  int unsigned measured_pass;
  int unsigned output_stalls;

  sdw_track #(
      .TICK_CYCLES(TICK_CYCLES),
      .SWEEP_LOG2 (SWEEP_LOG2)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .sched_all_abort     (sched_all_abort),
      .search_track_valid  (search_track_valid),
      .track_search_ready  (track_search_ready),
      .search_track_result (search_track_result),
      .sched_all_desc      (sched_all_desc),
      .sched_track_job     (sched_track_job),
      .sched_track_clear   (sched_track_clear),
      .cfg_track_epoch_wrap(cfg_track_epoch_wrap),
      .track_wr_valid      (track_wr_valid),
      .wr_track_ready      (wr_track_ready),
      .track_wr_result     (track_wr_result)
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
    $display("TEST FAILED track %s: %s", case_name, reason);
    $fatal(1, "TEST FAILED track %s: %s", case_name, reason);
  endtask

  // Read one packed value a line
  task automatic read_rows(input string name, input int unsigned width,
                           output sdw_tb_pkg::tb_hex_t rows[$]);
    string problem;
    problem = sdw_tb_pkg::read_hex({vec_dir, "/", name}, width, rows);
    if (problem != "") fail(problem);
  endtask

  // Split a line at spaces
  function automatic void split_words(input string line, output string words[$]);
    string word;
    words = {};
    word  = "";
    for (int c = 0; c < line.len(); c++) begin
      if ((line[c] == " ") || (line[c] == "\t")) begin
        if (word.len() != 0) words.push_back(word);
        word = "";
      end else begin
        word = {word, string'(line[c])};
      end
    end
    if (word.len() != 0) words.push_back(word);
  endfunction

  // Read a decimal word
  function automatic bit to_number(input string word, output int unsigned value);
    value = 0;
    if (word.len() == 0) return 1'b0;
    for (int c = 0; c < word.len(); c++) begin
      if ((word[c] < "0") || (word[c] > "9")) return 1'b0;
      value = value * 10 + int'(word[c]) - int'("0");
    end
    return 1'b1;
  endfunction

  // Read the event list
  task automatic read_events();
    int fd;
    string line;
    string words[$];
    int unsigned value;
    event_t item;
    fd = $fopen({vec_dir, "/track_events.txt"}, "r");
    if (fd == 0) fail("cannot open track_events.txt");
    while ($fgets(
        line, fd
    ) > 0) begin
      while ((line.len() > 0) && ((line[line.len()-1] == "\n") || (line[line.len()-1] == " ") ||
                                  (line[line.len()-1] == "\r")))
      line = line.substr(0, line.len() - 2);
      if ((line.len() == 0) || (line[0] == "#")) continue;
      split_words(line, words);
      if ((words.size() < 2) || !to_number(words[0], item.record))
        fail({"unparsed event: ", line});
      item.kind = words[1];
      item.args = {};
      item.line = line;
      for (int w = 2; w < words.size(); w++) begin
        if (!to_number(words[w], value)) fail({"unparsed event argument: ", line});
        item.args.push_back(value);
      end
      check_event(item);
      if ((events.size() != 0) && (item.record < events[events.size()-1].record))
        fail({"events out of order at: ", line});
      events.push_back(item);
    end
    $fclose(fd);
  endtask

  // Reject an event whose record or arguments do not fit its kind
  task automatic check_event(input event_t item);
    int unsigned slots;
    slots = item.args.size();
    if (item.record > in_rows.size()) fail({"event past the last record: ", item.line});
    unique case (item.kind)
      "drain", "wrap", "reset": begin
        if (item.args.size() != 0) fail({"event takes no arguments: ", item.line});
      end
      "abort": begin
        if (slots > MAX_CLEARS) fail({"more than four slots to clear: ", item.line});
      end
      "abort_inside": begin
        if (item.args.size() < 1) fail({"no cycle count: ", item.line});
        if (item.args[0] == 0) fail({"abort_inside needs at least one cycle: ", item.line});
        if (item.record >= in_rows.size()) fail({"abort_inside on no record: ", item.line});
        slots = item.args.size() - 1;
        if (slots > MAX_CLEARS) fail({"more than four slots to clear: ", item.line});
      end
      "idle_sweeps": begin
        if (item.args.size() != 1) fail({"idle_sweeps takes one count: ", item.line});
        cycle_limit += item.args[0] * SWEEP_CYCLES;
      end
      "sweep": begin
        if (item.args.size() != 2) fail({"sweep takes a cycle count and a record count: ", item.line});
        if (item.args[0] + SWEEP_MARGIN >= SWEEP_CYCLES) fail({"sweep lead too long: ", item.line});
        if (item.record + item.args[1] > in_rows.size())
          fail({"sweep window past the last record: ", item.line});
        cycle_limit += SWEEP_CYCLES;
      end
      default: fail({"unknown event: ", item.line});
    endcase
    foreach (item.args[a]) begin
      if (((item.kind == "abort") || ((item.kind == "abort_inside") && (a != 0))) &&
          (item.args[a] >= N_TRACKS))
        fail({"context slot out of range: ", item.line});
    end
  endtask

  // Load the case
  initial begin
    sdw_tb_pkg::tb_hex_t rows[$];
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
    gap_state   = seed | 1;
    ready_state = (seed * 7919) | 1;

    read_rows("track_in.hex", RESULT_W, rows);
    foreach (rows[r]) in_rows.push_back(sdw_result_t'(rows[r][RESULT_W-1:0]));
    read_rows("track_desc.hex", DESC_W, rows);
    foreach (rows[r]) desc_rows.push_back(sdw_job_desc_t'(rows[r][DESC_W-1:0]));
    read_rows("track_job.hex", JOB_VIEW_W, rows);
    foreach (rows[r]) job_rows.push_back(sdw_track_job_t'(rows[r][JOB_VIEW_W-1:0]));
    read_rows("track_out.hex", OUT_W, rows);
    foreach (rows[r]) out_rows.push_back(sdw_track_result_t'(rows[r][OUT_W-1:0]));

    if (in_rows.size() == 0) fail("track_in.hex holds no record");
    if (desc_rows.size() != in_rows.size()) fail("track_desc.hex and track_in.hex disagree");
    if (job_rows.size() != in_rows.size()) fail("track_job.hex and track_in.hex disagree");
    if (out_rows.size() > in_rows.size()) fail("track_out.hex holds more rows than records");

    // Check the tag of every record against its table slot and sequence bits
    foreach (in_rows[r]) begin
      if ((in_rows[r].tag.slot != JOB_W'(r % N_JOBS)) ||
          (in_rows[r].tag.seq != SEQ_TAG_W'(r % 16)))
        fail($sformatf("record %0d carries tag slot %0d seq %0d", r, in_rows[r].tag.slot,
                       in_rows[r].tag.seq));
    end

    cycle_limit = 100000 + 3000 * in_rows.size();
    read_events();
    done   = new[in_rows.size()];
    doomed = new[in_rows.size()];
    $display("tb_track: case %s seed %0d: %0d records, %0d outputs, %0d events", case_name, seed,
             in_rows.size(), out_rows.size(), events.size());
  end

  // Decide whether a record takes the update path
  function automatic bit on_update_path(input int unsigned record);
    return (in_rows[record].n_src != 0) && job_rows[record].param.enable;
  endfunction

  // Name the first field that differs
  function automatic string first_difference(input sdw_track_result_t got,
                                             input sdw_track_result_t expected);
    if (got.fields.state !== expected.fields.state)
      return $sformatf("fields.state got %0d expected %0d", got.fields.state,
                       expected.fields.state);
    if (got.fields.peak !== expected.fields.peak)
      return $sformatf("fields.peak got %0d expected %0d", got.fields.peak, expected.fields.peak);
    if (got.fields.updates !== expected.fields.updates)
      return $sformatf("fields.updates got %0d expected %0d", got.fields.updates,
                       expected.fields.updates);
    if (got.fields.residual !== expected.fields.residual)
      return $sformatf("fields.residual got %0d expected %0d", got.fields.residual,
                       expected.fields.residual);
    if (got.fields.az !== expected.fields.az)
      return $sformatf("fields.az got %0d expected %0d", got.fields.az, expected.fields.az);
    if (got.fields.el !== expected.fields.el)
      return $sformatf("fields.el got %0d expected %0d", got.fields.el, expected.fields.el);
    if (got.result.tag.slot !== expected.result.tag.slot)
      return $sformatf("result.tag.slot got %0d expected %0d", got.result.tag.slot,
                       expected.result.tag.slot);
    if (got.result.tag.seq !== expected.result.tag.seq)
      return $sformatf("result.tag.seq got %0d expected %0d", got.result.tag.seq,
                       expected.result.tag.seq);
    if (got.result.n_src !== expected.result.n_src)
      return $sformatf("result.n_src got %0d expected %0d", got.result.n_src,
                       expected.result.n_src);
    if (got.result.quality.log2_lmax !== expected.result.quality.log2_lmax)
      return $sformatf("result.quality.log2_lmax got %h expected %h",
                       got.result.quality.log2_lmax, expected.result.quality.log2_lmax);
    if (got.result.quality.log2_lnext !== expected.result.quality.log2_lnext)
      return $sformatf("result.quality.log2_lnext got %h expected %h",
                       got.result.quality.log2_lnext, expected.result.quality.log2_lnext);
    if (got.result.quality.log2_noise !== expected.result.quality.log2_noise)
      return $sformatf("result.quality.log2_noise got %h expected %h",
                       got.result.quality.log2_noise, expected.result.quality.log2_noise);
    if (got.result.quality.mdl_margin !== expected.result.quality.mdl_margin)
      return $sformatf("result.quality.mdl_margin got %h expected %h",
                       got.result.quality.mdl_margin, expected.result.quality.mdl_margin);
    for (int k = 0; k < MAX_SRC; k++) begin
      if (got.result.peak[k].az !== expected.result.peak[k].az)
        return $sformatf("result.peak[%0d].az got %0d expected %0d", k, got.result.peak[k].az,
                         expected.result.peak[k].az);
      if (got.result.peak[k].el !== expected.result.peak[k].el)
        return $sformatf("result.peak[%0d].el got %0d expected %0d", k, got.result.peak[k].el,
                         expected.result.peak[k].el);
      if (got.result.peak[k].cost !== expected.result.peak[k].cost)
        return $sformatf("result.peak[%0d].cost got %h expected %h", k,
                         got.result.peak[k].cost, expected.result.peak[k].cost);
    end
    if (got !== expected) return "unnamed bits";
    return "";
  endfunction

  // Step a random state by value
  function automatic int unsigned step_rand(input int unsigned state);
    int unsigned value;
    value = state ^ (state << 13);
    value = value ^ (value >> 17);
    return value ^ (value << 5);
  endfunction

  // Apply backpressure, a new pattern every 256 cycles
  // The state is assigned here rather than passed to next_rand, because with next_rand in this
  // block Verilator 5.052 read ready_state as 0 from the first cycle on and wr was never stalled.
  always @(negedge clk) begin
    int unsigned pick;
    if ((cycle % 256) == 0) begin
      ready_state = step_rand(ready_state);
      ready_mode  = ready_state % 5;
    end
    ready_state = step_rand(ready_state);
    pick = ready_state % 16;
    unique case (ready_mode)
      0, 1:    wr_track_ready <= 1'b1;
      2:       wr_track_ready <= pick < 12;
      3:       wr_track_ready <= pick < 4;
      default: wr_track_ready <= ((cycle / 32) % 2) == 0;
    endcase
  end

  // Check every handshake at the clock edge
  always @(posedge clk) begin
    int unsigned record;
    int unsigned latency;
    bit idle;
    string difference;
    cycle++;
    idle = in_unit.size() == 0;
    if (cycle > cycle_limit) fail($sformatf("watchdog: %0d cycles", cycle));
    if (!rst_n) begin
      held    = 1'b0;
      stalled = 0;
    end else begin
      // Output held while wr stalls it
      if (held && !track_wr_valid) fail($sformatf("valid dropped before wr took it, cycle %0d", cycle));
      if (held && (track_wr_result !== held_result))
        fail($sformatf("output changed before wr took it, cycle %0d", cycle));
      held        = track_wr_valid && !wr_track_ready && !sched_all_abort;
      held_result = track_wr_result;
      if ($isunknown(track_wr_valid) || $isunknown(track_search_ready))
        fail($sformatf("unknown handshake, cycle %0d", cycle));

      // Nothing leaves between an abort and the next offer
      if (after_abort && track_wr_valid)
        fail($sformatf("output valid after an abort before the next record, cycle %0d", cycle));

      if (measuring && track_wr_valid && !wr_track_ready) measure_stalls++;
      if (track_wr_valid && !wr_track_ready) output_stalls++;

      // Output
      if (track_wr_valid && wr_track_ready) begin
        if (in_unit.size() == 0) fail($sformatf("output with no record in the unit, cycle %0d", cycle));
        record = in_unit.pop_front();
        if (doomed[record])
          fail($sformatf("record %0d left before its abort_inside pulse", record));
        if (checked >= out_rows.size())
          fail($sformatf("record %0d leaves, more outputs than track_out.hex holds", record));
        difference = first_difference(track_wr_result, out_rows[checked]);
        if (difference != "") begin
          $display("tb_track: record %0d output %0d got      %h", record, checked,
                   track_wr_result);
          $display("tb_track: record %0d output %0d expected %h", record, checked,
                   out_rows[checked]);
          fail($sformatf("record %0d (output %0d) %s", record, checked, difference));
        end
        $display("tb_track: record %0d state %0d peak %0d updates %0d residual %0d az %0d el %0d",
                 record, track_wr_result.fields.state, track_wr_result.fields.peak,
                 track_wr_result.fields.updates, track_wr_result.fields.residual,
                 track_wr_result.fields.az, track_wr_result.fields.el);
        if (lead_shown && (record == lead_record)) begin
          $display("tb_track: record %0d leaves at sweep cycle %0s%0d", record,
                   (cycle < lead_sweep) ? "-" : "+",
                   (cycle < lead_sweep) ? lead_sweep - cycle : cycle - lead_sweep);
          lead_shown = 1'b0;
        end
        done[record] = 1'b1;
        checked++;
        if ((checked % PROGRESS_EVERY) == 0)
          $display("tb_track: %0d records offered, %0d checked, cycle %0d", offered, checked,
                   cycle);

        // Close the cycle count of a record taken while the unit was idle
        if (measuring && (record == measure_record)) begin
          measuring = 1'b0;
          latency   = cycle - measure_start - measure_stalls;
          if (measure_update) begin
            measured_update++;
            if (latency > worst_update) worst_update = latency;
            if (latency > UPDATE_LIMIT)
              fail($sformatf("record %0d on the update path took %0d cycles, limit %0d", record,
                             latency, UPDATE_LIMIT));
          end else begin
            measured_pass++;
            if (latency > worst_pass) worst_pass = latency;
            if (latency > PASS_LIMIT)
              fail($sformatf("record %0d passing through took %0d cycles, limit %0d", record,
                             latency, PASS_LIMIT));
          end
        end
      end

      // Input
      if (search_track_valid && track_search_ready) begin
        if (!offering) fail($sformatf("input taken with nothing offered, cycle %0d", cycle));

        // Count from acceptance into an empty unit. The record may enter work one cycle after
        // it is taken, so this count is at least the specified one. Cycles in which wr holds a
        // valid output are not counted.
        if (idle) begin
          measuring      = 1'b1;
          measure_update = on_update_path(offer_record);
          measure_record = offer_record;
          measure_start  = cycle;
          measure_stalls = 0;
        end
        in_unit.push_back(offer_record);
        taken = 1'b1;
        if (lead_shown && (offer_record == lead_record))
          $display("tb_track: record %0d taken at sweep cycle -%0d", offer_record,
                   lead_sweep - cycle);

        // Keep every track write within one sweep period of the last reset, idle sweeps or
        // window sweep, because a sweep the vectors do not place makes the tracks depend on timing.
        // A record taken before the sweep of its window is not counted.
        if ((cycle > segment_start) && (cycle - segment_start > longest_segment))
          longest_segment = cycle - segment_start;
        if ((cycle > segment_start) && (cycle - segment_start + UPDATE_LIMIT >= SWEEP_CYCLES))
          fail($sformatf("record %0d taken %0d cycles after the last reset, idle sweeps or sweep, %s",
                         offer_record, cycle - segment_start,
                         "too close to a second sweep for the expected tracks to hold"));
      end

      // Watchdog on a stalled input or output
      if ((search_track_valid && track_search_ready) || (track_wr_valid && wr_track_ready) ||
          (!search_track_valid && (in_unit.size() == 0)))
        stalled = 0;
      else stalled++;
      if (stalled > STALL_LIMIT)
        fail($sformatf("watchdog: no progress for %0d cycles, %0d records in the unit, cycle %0d",
                       STALL_LIMIT, in_unit.size(), cycle));
    end
  end

  // Offer one record after a random gap and wait until it is taken
  task automatic offer(input int unsigned record, input bit with_gap);
    int unsigned pick;
    int unsigned gap;

    // Offer the first record of a sweep window at once, so the sweep falls a known time after it
    if (lead_pending && (record == lead_record)) begin
      with_gap     = 1'b0;
      lead_pending = 1'b0;
    end
    if (with_gap) begin
      pick = next_rand(gap_state) % 16;
      if (pick < 6) gap = 0;
      else if (pick < 11) gap = 1 + next_rand(gap_state) % 8;
      else if (pick < 14) gap = 9 + next_rand(gap_state) % 92;
      else gap = 100 + next_rand(gap_state) % 600;
      repeat (gap) @(negedge clk);
    end

    // Reuse a table slot only after its previous record has left, as the job table does
    if (record >= N_JOBS) while (!done[record-N_JOBS]) @(negedge clk);

    // Hold the first record after a sweep window until the sweep has passed
    if (hold_pending && (record == hold_record)) begin
      while (cycle < hold_until) @(negedge clk);
      hold_pending = 1'b0;
    end

    sched_all_desc[record%N_JOBS]  = desc_rows[record];
    sched_track_job[record%N_JOBS] = job_rows[record];
    search_track_result            = in_rows[record];
    offer_record                   = record;
    taken                          = 1'b0;
    offering                       = 1'b1;
    after_abort                    = 1'b0;
    search_track_valid             = 1'b1;
    offered++;
    do @(negedge clk); while (!taken);
    search_track_valid = 1'b0;
    offering           = 1'b0;
  endtask

  // Wait until every earlier record has left
  task automatic wait_empty();
    while (in_unit.size() != 0) @(negedge clk);
  endtask

  task automatic drain();
    wait_empty();
    repeat (DRAIN_TAIL) @(negedge clk);
  endtask

  // Pulse abort, drop what the unit holds and clear the listed slots in the next cycle
  task automatic abort_pulse(input int unsigned slots[$]);
    sdw_track_clear_t clear;
    clear = '0;
    foreach (slots[s]) begin
      clear.valid[s] = 1'b1;
      clear.index[s] = TRACK_INDEX_W'(slots[s]);
    end
    sched_all_abort = 1'b1;
    after_abort     = 1'b1;
    @(negedge clk);
    sched_all_abort = 1'b0;
    foreach (in_unit[i]) begin
      done[in_unit[i]]   = 1'b1;
      doomed[in_unit[i]] = 1'b0;
      dropped++;
    end
    in_unit   = {};
    measuring = 1'b0;
    sched_track_clear = clear;
    show_near_sweep("clear");
    @(negedge clk);
    sched_track_clear = '0;
  endtask

  // Print where a clear or an epoch wrap falls against the sweep of an open window
  function automatic void show_near_sweep(input string what);
    int unsigned edge_cycle;
    edge_cycle = cycle + 1;
    if (hold_pending)
      $display("tb_track: %s sampled at sweep cycle %0s%0d", what,
               (edge_cycle < hold_until - SWEEP_MARGIN) ? "-" : "+",
               (edge_cycle < hold_until - SWEEP_MARGIN) ? hold_until - SWEEP_MARGIN - edge_cycle :
                                                          edge_cycle - hold_until + SWEEP_MARGIN);
  endfunction

  // First sweep of the store after a cycle, counted from the last reset
  function automatic int unsigned next_sweep(input int unsigned after);
    return sweep_base + ((after - sweep_base) / SWEEP_CYCLES + 1) * SWEEP_CYCLES;
  endfunction

  // Stop just before the next sweep and offer a window of records around it
  task automatic sweep_window(input event_t item);
    int unsigned sweep_cycle;
    drain();
    sweep_cycle = next_sweep(cycle);

    // A sweep that passed since the last reset, idle sweeps or sweep window has no model
    if (sweep_cycle != next_sweep(segment_start))
      fail($sformatf("sweep event at cycle %0d: the sweep of cycle %0d has passed in traffic",
                     cycle, next_sweep(segment_start)));
    if (sweep_cycle - cycle < item.args[0] + SWEEP_MARGIN)
      fail($sformatf("sweep event at cycle %0d: %0d cycles to the sweep, fewer than %0d", cycle,
                     sweep_cycle - cycle, item.args[0] + SWEEP_MARGIN));
    while (cycle + item.args[0] < sweep_cycle) @(negedge clk);
    hold_pending  = 1'b1;
    lead_pending  = item.args[1] != 0;
    lead_shown    = item.args[1] != 0;
    lead_record   = item.record;
    lead_sweep    = sweep_cycle;
    hold_record   = item.record + item.args[1];
    hold_until    = sweep_cycle + SWEEP_MARGIN;
    segment_start = sweep_cycle;
    sweeps_in_traffic++;
    $display("tb_track: sweep at cycle %0d, records %0d to %0d around it", sweep_cycle,
             item.record, hold_record);
  endtask

  // Perform one event
  task automatic perform(input event_t item, output bit offered_here);
    int unsigned slots[$];
    offered_here = 1'b0;
    $display("tb_track: event '%s' at cycle %0d, %0d records offered, %0d checked", item.line,
             cycle, offered, checked);
    if (hold_pending && ((item.kind == "reset") || (item.kind == "idle_sweeps") ||
                         (item.kind == "sweep")))
      fail({"event inside a sweep window: ", item.line});
    unique case (item.kind)
      "drain": drain();
      "abort": begin
        drain();
        slots = item.args;
        abort_pulse(slots);
      end
      "abort_inside": begin
        // Start from an empty unit, so the abort drops record n alone
        wait_empty();
        slots = item.args[1:$];
        doomed[item.record] = 1'b1;
        offer(item.record, 1'b0);
        repeat (item.args[0] - 1) @(negedge clk);
        abort_pulse(slots);
        offered_here = 1'b1;
      end
      "wrap": begin
        drain();
        cfg_track_epoch_wrap = 1'b1;
        show_near_sweep("epoch wrap");
        @(negedge clk);
        cfg_track_epoch_wrap = 1'b0;
      end
      "idle_sweeps": begin
        drain();
        repeat (item.args[0] * SWEEP_CYCLES + 16) @(negedge clk);
        if (item.args[0] >= 2) segment_start = cycle;
      end
      "reset": begin
        drain();
        rst_n = 1'b0;
        repeat (RESET_CYCLES) @(negedge clk);
        rst_n = 1'b1;
        segment_start = cycle;
        sweep_base = cycle;
      end
      "sweep": sweep_window(item);
      default: fail({"unknown event: ", item.line});
    endcase
  endtask

  // Run the records and events
  initial begin
    int unsigned next_event;
    bit offered_here;
    bit skip_offer;
    rst_n                = 1'b0;
    sched_all_abort      = 1'b0;
    search_track_valid   = 1'b0;
    search_track_result  = '0;
    sched_track_clear    = '0;
    cfg_track_epoch_wrap = 1'b0;
    offering             = 1'b0;
    after_abort          = 1'b0;
    for (int j = 0; j < N_JOBS; j++) begin
      sched_all_desc[j]  = '0;
      sched_track_job[j] = '0;
    end
    hold_pending         = 1'b0;
    lead_pending         = 1'b0;
    lead_shown           = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    segment_start = cycle;
    sweep_base = cycle;
    repeat (2) @(negedge clk);

    next_event = 0;
    for (int unsigned record = 0; record <= in_rows.size(); record++) begin
      skip_offer = 1'b0;
      while ((next_event < events.size()) && (events[next_event].record == record)) begin
        perform(events[next_event], offered_here);
        if (offered_here && skip_offer) fail({"two abort_inside events on one record"});
        skip_offer |= offered_here;
        next_event++;
      end
      if ((record < in_rows.size()) && !skip_offer) offer(record, 1'b1);
      if ((record < in_rows.size()) && ((record + 1) % PROGRESS_EVERY == 0))
        $display("tb_track: %0d records offered, %0d checked, cycle %0d", offered, checked, cycle);
    end

    drain();
    if (hold_pending) while (cycle < hold_until) @(negedge clk);
    if (checked != out_rows.size())
      fail($sformatf("%0d outputs, track_out.hex holds %0d", checked, out_rows.size()));
    $display("tb_track: %0d records offered, %0d dropped by aborts, %0d outputs match", offered,
             dropped, checked);
    $display("tb_track: worst update path %0d cycles (%0d measured, limit %0d)", worst_update,
             measured_update, UPDATE_LIMIT);
    $display("tb_track: worst pass-through %0d cycles (%0d measured, limit %0d)", worst_pass,
             measured_pass, PASS_LIMIT);
    $display("tb_track: %0d cycles with an output waiting on wr", output_stalls);
    $display("tb_track: longest traffic between resets and idle sweeps %0d cycles (sweep period %0d)",
             longest_segment, SWEEP_CYCLES);
    $display("tb_track: %0d sweeps inside traffic", sweeps_in_traffic);
    $display("TEST PASSED track %s", case_name);
    $finish;
  end

endmodule
