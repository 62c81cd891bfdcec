// Drift unit testbench

module tb_drift;
  import sdw_pkg::*;

  localparam int unsigned LINE_W = 512;
  localparam int unsigned CAL_LINES = N_BANKS * CAL_ENTRIES;
  localparam int unsigned WATCHDOG = 20000;
  localparam int unsigned DRAIN_CYCLES = 300;

  typedef logic [LINE_W-1:0] line_t;

  logic                        clk;
  logic                        rst_n;
  logic                        tb_rst_n;
  logic                        cut_reset_q;
  int                          reset_left_q;
  logic                        sched_all_abort;
  logic                        ingest_drift_valid;
  logic                        drift_ingest_ready;
  sdw_ing_smp_t                ingest_drift_smp;
  sdw_job_desc_t  [N_JOBS-1:0] sched_all_desc;
  sdw_bank_dual_t [N_BANKS-1:0] cfg_all_dual;
  logic                        drift_cfg_cal_valid;
  sdw_cal_req_t                drift_cfg_cal_req;
  sdw_cal_coef_t               cfg_drift_cal_coef;
  logic                        drift_sched_evt_valid;
  sdw_drift_evt_t              drift_sched_evt;
  logic                        drift_cov_valid;
  logic                        cov_drift_ready;
  sdw_cal_smp_t                drift_cov_smp;

  sdw_drift dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .sched_all_abort      (sched_all_abort),
      .ingest_drift_valid   (ingest_drift_valid),
      .drift_ingest_ready   (drift_ingest_ready),
      .ingest_drift_smp     (ingest_drift_smp),
      .sched_all_desc       (sched_all_desc),
      .cfg_all_dual         (cfg_all_dual),
      .drift_cfg_cal_valid  (drift_cfg_cal_valid),
      .drift_cfg_cal_req    (drift_cfg_cal_req),
      .cfg_drift_cal_coef   (cfg_drift_cal_coef),
      .drift_sched_evt_valid(drift_sched_evt_valid),
      .drift_sched_evt      (drift_sched_evt),
      .drift_cov_valid      (drift_cov_valid),
      .cov_drift_ready      (cov_drift_ready),
      .drift_cov_smp        (drift_cov_smp)
  );

  // Vectors
  line_t        in_lines      [$];
  line_t        desc_lines    [$];
  line_t        dual_lines    [$];
  line_t        cal_lines     [$];
  line_t        abort_lines   [$];
  line_t        out_lines     [$];
  line_t        evt_lines     [$];
  line_t        req_lines     [$];
  string        vec_dir;
  string        case_name;
  int           seed;
  int           abort_out_mark[$];
  int           abort_evt_mark[$];

  // Hold measurement state, also read by the output side
  bit           released_q;
  bit           hold_free_q;

  // Own generator, xorshift
  logic  [31:0] rng_q;

  function automatic logic [31:0] next_random(input logic [31:0] state);
    logic [31:0] value;
    value = state;
    value ^= value << 13;
    value ^= value >> 17;
    value ^= value << 5;
    return value;
  endfunction

  // A cut line with this bit set resets the unit at once
  localparam int unsigned CUT_AT_ONCE_BIT = 30;

  function automatic int cut_line(input line_t line);
    line_t value;
    value = line;
    value[CUT_AT_ONCE_BIT] = 1'b0;
    return int'(value);
  endfunction

  task automatic read_lines(input string name, output line_t lines[$], input bit required);
    sdw_tb_pkg::tb_hex_t words[$];
    string problem;
    problem = sdw_tb_pkg::read_hex({vec_dir, "/", name}, LINE_W, words, required);
    if (problem != "") fail(problem);
    lines = {};
    foreach (words[i]) lines.push_back(words[i][LINE_W-1:0]);
  endtask

  task automatic fail(input string reason);
    $display("TEST FAILED drift %s: %s", case_name, reason);
    $fatal(1);
  endtask

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Load the case
  int n_in;
  int n_out;
  int n_evt;
  int n_req;
  bit loaded;

  initial begin
    loaded = 1'b0;
    if (!$value$plusargs("vec_dir=%s", vec_dir)) begin
      $display("TEST FAILED drift unknown: +vec_dir not given");
      $fatal(1);
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    case_name = vec_dir;
    for (int k = vec_dir.len() - 1; k >= 0; k--) begin
      if (vec_dir[k] == "/") begin
        case_name = vec_dir.substr(k + 1, vec_dir.len() - 1);
        break;
      end
    end
    read_lines("in_smp.hex", in_lines, 1'b1);
    read_lines("desc.hex", desc_lines, 1'b1);
    read_lines("dual.hex", dual_lines, 1'b1);
    read_lines("cal.hex", cal_lines, 1'b1);
    read_lines("abort.hex", abort_lines, 1'b1);
    read_lines("out_smp.hex", out_lines, 1'b1);
    read_lines("out_evt.hex", evt_lines, 1'b1);
    read_lines("out_cal.hex", req_lines, 1'b1);
    n_in  = in_lines.size();
    n_out = out_lines.size();
    n_evt = evt_lines.size();
    n_req = req_lines.size();
    if (dual_lines.size() != desc_lines.size()) begin
      fail($sformatf("dual.hex has %0d lines, desc.hex %0d", dual_lines.size(), desc_lines.size()));
    end
    if (cal_lines.size() != CAL_LINES) begin
      fail($sformatf("cal.hex has %0d lines, expected %0d", cal_lines.size(), CAL_LINES));
    end

    // Count the outputs of the jobs completed before each abort
    foreach (abort_lines[a]) begin
      int markers;
      int out_mark;
      markers = 0;
      for (int k = 0; k < cut_line(abort_lines[a]); k++) begin
        sdw_ing_smp_t smp;
        smp = sdw_ing_smp_t'(in_lines[k][$bits(sdw_ing_smp_t)-1:0]);
        if (smp.eop) begin
          markers++;
        end
      end
      out_mark = 0;
      for (int k = 0, seen = 0; k < n_out && seen < markers; k++) begin
        sdw_cal_smp_t smp;
        smp = sdw_cal_smp_t'(out_lines[k][$bits(sdw_cal_smp_t)-1:0]);
        out_mark = k + 1;
        if (smp.eop) begin
          seen++;
        end
      end
      abort_out_mark.push_back(out_mark);
      abort_evt_mark.push_back(markers);
    end
    $display("drift %s: %0d input lines, %0d jobs, %0d output beats, %0d aborts, seed %0d",
             case_name, n_in, desc_lines.size(), n_out, abort_lines.size(), seed);
    loaded = 1'b1;
  end

  // Reset
  initial begin
    tb_rst_n = 1'b0;
    wait (loaded);
    repeat (3 + (seed % 7)) @(posedge clk);
    tb_rst_n <= 1'b1;
  end

  // Drive the input with gaps and aborts
  typedef enum logic [2:0] {
    DRV_RUN,
    DRV_DRAIN,
    DRV_DELAY,
    DRV_PULSE,
    DRV_DONE
  } drive_state_e;

  drive_state_e        drive_q;
  int                  in_idx_q;
  int                  job_q;
  int                  abort_idx_q;
  int                  delay_q;
  int                  out_idx_q;
  int                  evt_idx_q;
  int                  req_idx_q;
  int                  idle_q;
  int                  drain_q;
  int                  jobs_done_q;
  bit                  new_job_q;
  logic          [1:0] resp_valid_q;
  sdw_cal_coef_t       resp_q       [2];

  always @(posedge clk) begin
    if (!tb_rst_n) begin
      rng_q              <= 32'(seed) ^ 32'h9E3779B9;
      drive_q            <= DRV_RUN;
      in_idx_q           <= 0;
      job_q              <= 0;
      abort_idx_q        <= 0;
      delay_q            <= 0;
      new_job_q          <= 1'b1;
      ingest_drift_valid <= 1'b0;
      ingest_drift_smp   <= '0;
      sched_all_abort    <= 1'b0;
      sched_all_desc     <= '0;
      cfg_all_dual       <= '0;
      cut_reset_q        <= 1'b0;
      reset_left_q       <= 0;
    end else begin
      logic [31:0] r;
      int          idx;
      bit          job_start;
      if (cut_reset_q) begin
        if (reset_left_q == 0) begin
          cut_reset_q <= 1'b0;
        end else begin
          reset_left_q <= reset_left_q - 1;
        end
      end
      r = next_random(rng_q);
      rng_q <= r;
      idx = in_idx_q;
      sched_all_abort <= 1'b0;

      // Finish a handshake
      if (ingest_drift_valid && drift_ingest_ready) begin
        idx = in_idx_q + 1;
        in_idx_q <= idx;
        new_job_q <= ingest_drift_smp.eop;
        ingest_drift_valid <= 1'b0;
      end

      unique case (drive_q)
        DRV_RUN: begin
          if (!(ingest_drift_valid && !drift_ingest_ready)) begin
            if (abort_idx_q < abort_lines.size() && idx == cut_line(
                    abort_lines[abort_idx_q]
                ) && abort_lines[abort_idx_q][CUT_AT_ONCE_BIT]) begin
              // Reset in the cycle after the handshake, with the last sample still in the product stage
              abort_idx_q  <= abort_idx_q + 1;
              new_job_q    <= 1'b1;
              cut_reset_q  <= 1'b1;
              reset_left_q <= 1;
              $display("drift %s: reset at once before input line %0d", case_name, idx);
            end else if (abort_idx_q < abort_lines.size() && idx == cut_line(
                    abort_lines[abort_idx_q]
                )) begin
              drive_q <= DRV_DRAIN;
            end else if (idx >= n_in) begin
              drive_q <= DRV_DONE;
            end else if (r[3:0] < 4'd3) begin
              ingest_drift_valid <= 1'b0;
            end else begin
              job_start = (idx == 0) || new_job_q ||
                          (ingest_drift_valid && drift_ingest_ready && ingest_drift_smp.eop);
              if (job_start) begin
                sdw_ing_smp_t  first;
                sdw_job_desc_t job_desc;
                first = sdw_ing_smp_t'(in_lines[idx][$bits(sdw_ing_smp_t)-1:0]);
                if (job_q >= desc_lines.size()) begin
                  fail("desc.hex has fewer lines than jobs");
                end
                job_desc = sdw_job_desc_t'(desc_lines[job_q][$bits(sdw_job_desc_t)-1:0]);
                sched_all_desc[first.tag.slot] <= job_desc;
                cfg_all_dual[job_desc.bank] <= sdw_bank_dual_t'(dual_lines[job_q][$bits(
                    sdw_bank_dual_t
                )-1:0]);
                job_q <= job_q + 1;
                new_job_q <= 1'b0;
              end
              ingest_drift_valid <= 1'b1;
              ingest_drift_smp   <= sdw_ing_smp_t'(in_lines[idx][$bits(sdw_ing_smp_t)-1:0]);
            end
          end
        end
        DRV_DRAIN: begin
          if (out_idx_q >= abort_out_mark[abort_idx_q] && evt_idx_q >= abort_evt_mark[abort_idx_q]) begin
            drive_q <= DRV_DELAY;
            delay_q <= int'(r % 41);
          end
        end
        DRV_DELAY: begin
          if (delay_q == 0 && ((abort_idx_q + seed) % 2 == 1)) begin
            drive_q      <= DRV_RUN;
            abort_idx_q  <= abort_idx_q + 1;
            new_job_q    <= 1'b1;
            cut_reset_q  <= 1'b1;
            reset_left_q <= 1 + int'(r % 3);
            $display("drift %s: reset before input line %0d", case_name, idx);
          end else if (delay_q == 0) begin
            drive_q <= DRV_PULSE;
            sched_all_abort <= 1'b1;
            $display("drift %s: abort before input line %0d", case_name, idx);
          end else begin
            delay_q <= delay_q - 1;
          end
        end
        DRV_PULSE: begin
          drive_q     <= DRV_RUN;
          abort_idx_q <= abort_idx_q + 1;
          new_job_q   <= 1'b1;
        end
        default: ;
      endcase
    end
  end

  // Cut a job by a reset of the unit alone, offering the next line during the reset
  assign rst_n = tb_rst_n && !cut_reset_q;

  // Answer calibration reads and check them
  always @(posedge clk) begin
    if (!tb_rst_n) begin
      resp_valid_q <= '0;
      req_idx_q    <= 0;
    end else begin
      resp_valid_q[0] <= drift_cfg_cal_valid;
      resp_valid_q[1] <= resp_valid_q[0];
      resp_q[1]       <= resp_q[0];
      if (drift_cfg_cal_valid) begin
        if (req_idx_q >= n_req) begin
          fail("calibration read beyond the expected reads");
        end
        if (drift_cfg_cal_req != sdw_cal_req_t'(req_lines[req_idx_q][$bits(
                sdw_cal_req_t
            )-1:0])) begin
          fail($sformatf(
               "calibration read %0d: got %h expected %h",
               req_idx_q,
               drift_cfg_cal_req,
               req_lines[req_idx_q][$bits(
                   sdw_cal_req_t
               )-1:0]
               ));
        end
        resp_q[0] <= sdw_cal_coef_t'(cal_lines[{
          drift_cfg_cal_req.bank, drift_cfg_cal_req.addr
        }][$bits(
            sdw_cal_coef_t
        )-1:0]);
        req_idx_q <= req_idx_q + 1;
      end else begin
        resp_q[0] <= sdw_cal_coef_t'($urandom);
      end
    end
  end

  assign cfg_drift_cal_coef = resp_q[1];

  // Check outputs with random backpressure
  always @(posedge clk) begin
    if (!tb_rst_n) begin
      out_idx_q       <= 0;
      evt_idx_q       <= 0;
      jobs_done_q     <= 0;
      cov_drift_ready <= 1'b0;
    end else begin
      cov_drift_ready <= (hold_free_q && !released_q) || (($urandom % 8) < 5);
      if (drift_cov_valid && cov_drift_ready) begin
        sdw_cal_smp_t expected;
        if (out_idx_q >= n_out) begin
          fail($sformatf("extra output beat %h", drift_cov_smp));
        end
        expected = sdw_cal_smp_t'(out_lines[out_idx_q][$bits(sdw_cal_smp_t)-1:0]);
        if (drift_cov_smp != expected) begin
          fail($sformatf("output beat %0d: got %h expected %h", out_idx_q, drift_cov_smp, expected
               ));
        end
        out_idx_q <= out_idx_q + 1;
        if (drift_cov_smp.eop) begin
          jobs_done_q <= jobs_done_q + 1;
          $display("drift %s: job %0d done, status %s, beat %0d", case_name, jobs_done_q,
                   drift_cov_smp.err.name(), out_idx_q);
        end
      end
      if (drift_sched_evt_valid) begin
        if (evt_idx_q >= n_evt) begin
          fail("extra drift event");
        end
        if (drift_sched_evt != sdw_drift_evt_t'(evt_lines[evt_idx_q][$bits(
                sdw_drift_evt_t
            )-1:0])) begin
          fail($sformatf(
               "drift event %0d: got %h expected %h",
               evt_idx_q,
               drift_sched_evt,
               evt_lines[evt_idx_q][$bits(
                   sdw_drift_evt_t
               )-1:0]
               ));
        end
        evt_idx_q <= evt_idx_q + 1;
      end
    end
  end

  // Measure the time from the input marker to the event and to the release of the input
  // Drift posts a job's event and releases its input before it accepts the next marker, so one
  // marker time is enough. Every other job keeps cov ready from its marker to the release, so its
  // hold is measured without output stalls.
  int cycle_q;
  int marker_at_q;
  int markers_q;
  int event_wait_max;
  int release_wait_max;
  int release_stall_max;
  int output_stalls;

  always @(posedge clk) begin
    if (!tb_rst_n || sched_all_abort || !rst_n) begin
      marker_at_q      <= -1;
      released_q       <= 1'b1;
      hold_free_q      <= 1'b0;
      markers_q        <= (!tb_rst_n) ? 0 : markers_q;
      event_wait_max   <= (!tb_rst_n) ? 0 : event_wait_max;
      release_wait_max <= (!tb_rst_n) ? 0 : release_wait_max;
      release_stall_max <= (!tb_rst_n) ? 0 : release_stall_max;
      output_stalls     <= (!tb_rst_n) ? 0 : output_stalls;
    end else begin
      if (drift_cov_valid && !cov_drift_ready) output_stalls <= output_stalls + 1;
      if (ingest_drift_valid && drift_ingest_ready && ingest_drift_smp.eop) begin
        marker_at_q <= cycle_q;
        markers_q   <= markers_q + 1;
        released_q  <= 1'b0;
        hold_free_q <= (markers_q % 2 == 0);
      end else if (drift_ingest_ready && !released_q) begin
        released_q <= 1'b1;
        if (hold_free_q && cycle_q - marker_at_q > release_wait_max) begin
          release_wait_max <= cycle_q - marker_at_q;
        end
        if (!hold_free_q && cycle_q - marker_at_q > release_stall_max) begin
          release_stall_max <= cycle_q - marker_at_q;
        end
      end
      if (drift_sched_evt_valid && marker_at_q >= 0 && cycle_q - marker_at_q > event_wait_max) begin
        event_wait_max <= cycle_q - marker_at_q;
      end
    end
  end

  // Finish or time out
  int last_progress_q;
  int progress_sum;

  always @(posedge clk) begin
    if (!tb_rst_n) begin
      cycle_q         <= 0;
      last_progress_q <= 0;
      drain_q         <= 0;
      idle_q          <= 0;
    end else begin
      cycle_q <= cycle_q + 1;
      progress_sum = in_idx_q + out_idx_q + evt_idx_q + req_idx_q + int'(drive_q);
      if (progress_sum != idle_q) begin
        idle_q          <= progress_sum;
        last_progress_q <= cycle_q;
      end else if (cycle_q - last_progress_q > int'(WATCHDOG)) begin
        fail($sformatf(
             "watchdog: no progress for %0d cycles (in %0d/%0d, out %0d/%0d, events %0d/%0d)",
             WATCHDOG,
             in_idx_q,
             n_in,
             out_idx_q,
             n_out,
             evt_idx_q,
             n_evt
             ));
      end
      if (drive_q == DRV_DONE && out_idx_q == n_out && evt_idx_q == n_evt && req_idx_q == n_req) begin
        drain_q <= drain_q + 1;
        if (drain_q == int'(DRAIN_CYCLES)) begin
          $display("drift %s: %0d beats, %0d events, %0d calibration reads in %0d cycles",
                   case_name, n_out, n_evt, n_req, cycle_q);
          $display("drift %s: longest wait from input marker to drift event %0d cycles", case_name,
                   event_wait_max);
          $display("drift %s: longest wait from input marker to input release %0d cycles",
                   case_name, release_wait_max);
          $display("drift %s: longest wait from input marker to input release with cov stalls %0d cycles",
                   case_name, release_stall_max);
          $display("drift %s: %0d cycles with an output beat waiting on cov", case_name,
                   output_stalls);
          $display("TEST PASSED drift %s", case_name);
          $finish;
        end
      end
    end
  end

endmodule
