// Ingest unit testbench

module tb_ingest;
  import sdw_pkg::*;

  localparam int unsigned LINE_W = 2048;
  localparam int unsigned AXIS_W = 1 + TUSER_W + TDATA_W;
  localparam int unsigned GRANT_W = 1 + SEQ_W + JOB_W;
  localparam int unsigned WATCHDOG = 20000;
  localparam int unsigned DRAIN_CYCLES = 200;

  typedef logic [LINE_W-1:0] line_t;

  logic                        clk;
  logic                        rst_n;
  logic                        tb_rst_n;
  logic                        cut_reset_q;
  int                          reset_left_q;
  int                          hdr_skip_q;
  int                          close_skip_q;
  logic                        sched_all_abort;
  logic                        s_axis_tvalid;
  logic                        s_axis_tready;
  logic          [TDATA_W-1:0] s_axis_tdata;
  logic          [TUSER_W-1:0] s_axis_tuser;
  logic                        s_axis_tlast;
  logic                        ingest_sched_alloc_req;
  logic                        sched_ingest_alloc_gnt;
  logic          [  JOB_W-1:0] sched_ingest_alloc_slot;
  logic          [  SEQ_W-1:0] sched_ingest_alloc_seq;
  logic                        sched_ingest_alloc_bank;
  logic                        ingest_sched_hdr_valid;
  sdw_hdr_evt_t                ingest_sched_hdr;
  logic                        ingest_sched_close_valid;
  logic          [  JOB_W-1:0] ingest_sched_close_slot;
  sdw_bank_tab_t [N_BANKS-1:0] cfg_all_tab;
  sdw_bank_dual_t [N_BANKS-1:0] cfg_all_dual;
  logic                        ingest_drift_valid;
  logic                        drift_ingest_ready;
  sdw_ing_smp_t                ingest_drift_smp;

  sdw_ingest dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .sched_all_abort         (sched_all_abort),
      .s_axis_tvalid           (s_axis_tvalid),
      .s_axis_tready           (s_axis_tready),
      .s_axis_tdata            (s_axis_tdata),
      .s_axis_tuser            (s_axis_tuser),
      .s_axis_tlast            (s_axis_tlast),
      .ingest_sched_alloc_req  (ingest_sched_alloc_req),
      .sched_ingest_alloc_gnt  (sched_ingest_alloc_gnt),
      .sched_ingest_alloc_slot (sched_ingest_alloc_slot),
      .sched_ingest_alloc_seq  (sched_ingest_alloc_seq),
      .sched_ingest_alloc_bank (sched_ingest_alloc_bank),
      .ingest_sched_hdr_valid  (ingest_sched_hdr_valid),
      .ingest_sched_hdr        (ingest_sched_hdr),
      .ingest_sched_close_valid(ingest_sched_close_valid),
      .ingest_sched_close_slot (ingest_sched_close_slot),
      .cfg_all_tab             (cfg_all_tab),
      .cfg_all_dual            (cfg_all_dual),
      .ingest_drift_valid      (ingest_drift_valid),
      .drift_ingest_ready      (drift_ingest_ready),
      .ingest_drift_smp        (ingest_drift_smp)
  );

  // Vectors
  line_t axis_lines [$];
  line_t grant_lines [$];
  line_t tab_lines [$];
  line_t dual_lines [$];
  line_t abort_lines [$];
  line_t out_lines [$];
  line_t hdr_lines [$];
  line_t close_lines [$];
  string vec_dir;
  string case_name;
  int    seed;
  int    abort_out_mark [$];
  int    abort_hdr_mark [$];
  int    abort_close_mark [$];
  int    abort_position [$];
  int    abort_resume [$];
  int    n_in;
  int    n_out;
  int    n_hdr;
  int    n_close;
  bit    loaded;

  function automatic logic [31:0] next_random(input logic [31:0] state);
    logic [31:0] value;
    value = state;
    value ^= value << 13;
    value ^= value >> 17;
    value ^= value << 5;
    return value;
  endfunction

  task automatic fail(input string reason);
    $display("TEST FAILED ingest %s: %s", case_name, reason);
    $fatal(1);
  endtask

  task automatic read_lines(input string name, output line_t lines[$]);
    sdw_tb_pkg::tb_hex_t words[$];
    string problem;
    problem = sdw_tb_pkg::read_hex({vec_dir, "/", name}, LINE_W, words);
    if (problem != "") fail(problem);
    lines = {};
    foreach (words[i]) lines.push_back(words[i][LINE_W-1:0]);
  endtask

  function automatic logic axis_last(input int line);
    return axis_lines[line][AXIS_W-1];
  endfunction

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Load the case and find the outputs due before each abort
  initial begin
    loaded = 1'b0;
    if (!$value$plusargs("vec_dir=%s", vec_dir)) begin
      $display("TEST FAILED ingest unknown: +vec_dir not given");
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
    read_lines("in_axis.hex", axis_lines);
    read_lines("alloc.hex", grant_lines);
    read_lines("tab.hex", tab_lines);
    read_lines("dual.hex", dual_lines);
    read_lines("abort.hex", abort_lines);
    read_lines("out_smp.hex", out_lines);
    read_lines("out_hdr.hex", hdr_lines);
    read_lines("out_close.hex", close_lines);
    n_in    = axis_lines.size();
    n_out   = out_lines.size();
    n_hdr   = hdr_lines.size();
    n_close = close_lines.size();
    if (tab_lines.size() != N_BANKS) begin
      fail("tab.hex must hold one line per bank");
    end
    if (dual_lines.size() != N_BANKS) begin
      fail("dual.hex must hold one line per bank");
    end
    foreach (abort_lines[a]) begin
      int packet;
      int position;
      int markers;
      int mark;
      packet   = 0;
      position = 0;
      for (int k = 0; k < int'(abort_lines[a]); k++) begin
        if (axis_last(k)) begin
          packet++;
          position = 0;
        end else begin
          position++;
        end
      end

      // Count the beats due before the abort
      // Earlier aborted packets have no marker, and the aborted packet's own samples follow.
      markers = 0;
      mark    = 0;
      while (mark < n_out && markers < packet - a) begin
        sdw_ing_smp_t seen;
        seen = sdw_ing_smp_t'(out_lines[mark][$bits(sdw_ing_smp_t)-1:0]);
        if (seen.eop) begin
          markers++;
        end
        mark++;
      end
      while (mark < n_out) begin
        sdw_ing_smp_t smp;
        logic [GRANT_W-1:0] grant;
        smp   = sdw_ing_smp_t'(out_lines[mark][$bits(sdw_ing_smp_t)-1:0]);
        grant = grant_lines[packet][GRANT_W-1:0];
        if (smp.eop || smp.tag.slot != grant[GRANT_W-1-:JOB_W] ||
            smp.tag.seq != grant[1+:SEQ_TAG_W]) begin
          break;
        end
        mark++;
      end
      abort_out_mark.push_back(mark);
      abort_hdr_mark.push_back(packet + ((position > 2) ? 1 : 0));
      abort_close_mark.push_back(packet);
      abort_position.push_back(position);
      mark = int'(abort_lines[a]);
      while (mark < n_in && !axis_last(
          mark
      )) begin
        mark++;
      end
      abort_resume.push_back(mark + 1);
    end
    cfg_all_tab[0] = sdw_bank_tab_t'(tab_lines[0][$bits(sdw_bank_tab_t)-1:0]);
    cfg_all_tab[1] = sdw_bank_tab_t'(tab_lines[1][$bits(sdw_bank_tab_t)-1:0]);
    cfg_all_dual[0] = sdw_bank_dual_t'(dual_lines[0][$bits(sdw_bank_dual_t)-1:0]);
    cfg_all_dual[1] = sdw_bank_dual_t'(dual_lines[1][$bits(sdw_bank_dual_t)-1:0]);
    $display("ingest %s: %0d beats, %0d packets, %0d output beats, %0d aborts, seed %0d",
             case_name, n_in, grant_lines.size(), n_out, abort_lines.size(), seed);
    $display("ingest %s: bank 0 %s, bank 1 %s", case_name, cfg_all_dual[0].dual ? "dual" : "single",
             cfg_all_dual[1].dual ? "dual" : "single");
    loaded = 1'b1;
  end

  // Reset
  initial begin
    tb_rst_n = 1'b0;
    wait (loaded);
    repeat (3 + (seed % 7)) @(posedge clk);
    tb_rst_n <= 1'b1;
  end

  // Cut a packet by a reset of the unit alone, offering the next packet during the reset
  assign rst_n = tb_rst_n && !cut_reset_q;

  // Drive beats with gaps and aborts
  typedef enum logic [2:0] {
    DRV_RUN,
    DRV_DRAIN,
    DRV_DELAY,
    DRV_DONE
  } drive_state_e;

  drive_state_e        drive_q;
  logic         [31:0] rng_q;
  int                  in_idx_q;
  int                  abort_idx_q;
  int                  delay_q;
  int                  grant_idx_q;
  int                  grant_wait_q;
  int                  out_idx_q;
  int                  hdr_idx_q;
  int                  close_idx_q;
  int                  packet_q;
  bit                  full_rate;
  int                  full_beats_q;
  int                  full_stalls_q;

  always @(posedge clk) begin
    if (!tb_rst_n) begin
      rng_q           <= 32'(seed) ^ 32'h2545F491;
      drive_q         <= DRV_RUN;
      in_idx_q        <= 0;
      packet_q        <= 0;
      abort_idx_q     <= 0;
      delay_q         <= 0;
      s_axis_tvalid   <= 1'b0;
      s_axis_tdata    <= '0;
      s_axis_tuser    <= '0;
      s_axis_tlast    <= 1'b0;
      sched_all_abort <= 1'b0;
      cut_reset_q     <= 1'b0;
      reset_left_q    <= 0;
      hdr_skip_q      <= 0;
      close_skip_q    <= 0;
    end else begin
      logic [31:0] r;
      int          idx;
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
      if (s_axis_tvalid && s_axis_tready) begin
        idx = in_idx_q + 1;
        in_idx_q <= idx;
        s_axis_tvalid <= 1'b0;
        if (s_axis_tlast) begin
          packet_q <= packet_q + 1;
        end
      end
      unique case (drive_q)
        DRV_RUN: begin
          if (!(s_axis_tvalid && !s_axis_tready)) begin
            if (abort_idx_q < abort_lines.size() && idx == int'(abort_lines[abort_idx_q])) begin
              drive_q <= DRV_DRAIN;
            end else if (idx >= n_in) begin
              drive_q <= DRV_DONE;
            end else if (r[3:0] < 4'd3 && !full_rate) begin
              s_axis_tvalid <= 1'b0;
            end else begin
              s_axis_tvalid <= 1'b1;
              {s_axis_tlast, s_axis_tuser, s_axis_tdata} <= axis_lines[idx][AXIS_W-1:0];
            end
          end
        end
        DRV_DRAIN: begin
          if (out_idx_q >= abort_out_mark[abort_idx_q] &&
              hdr_idx_q + hdr_skip_q >= abort_hdr_mark[abort_idx_q] &&
              close_idx_q + close_skip_q >= abort_close_mark[abort_idx_q]) begin
            drive_q <= DRV_DELAY;
            delay_q <= int'(r % 41);
          end
        end
        DRV_DELAY: begin
          if (delay_q == 0 && ((abort_idx_q + seed) % 2 == 1)) begin
            drive_q      <= DRV_RUN;
            cut_reset_q  <= 1'b1;
            reset_left_q <= 1 + int'(r % 3);
            in_idx_q     <= abort_resume[abort_idx_q];
            packet_q     <= packet_q + 1;
            close_skip_q <= close_skip_q + 1;
            if (abort_position[abort_idx_q] <= 2) begin
              hdr_skip_q <= hdr_skip_q + 1;
            end
            abort_idx_q <= abort_idx_q + 1;
            $display("ingest %s: reset before beat %0d, resuming at beat %0d", case_name, idx,
                     abort_resume[abort_idx_q]);
          end else if (delay_q == 0) begin
            drive_q         <= DRV_RUN;
            sched_all_abort <= 1'b1;
            abort_idx_q     <= abort_idx_q + 1;
            $display("ingest %s: abort before beat %0d", case_name, idx);
          end else begin
            delay_q <= delay_q - 1;
          end
        end
        default: ;
      endcase
    end
  end

  // Play the job table
  // A full-rate packet is granted in the cycle of its request, as the job table does, and any
  // other packet after a random delay.
  logic               gnt_q;
  logic [GRANT_W-1:0] gnt_value_q;
  logic               gnt_now;
  logic [GRANT_W-1:0] gnt_next_value;

  assign gnt_now = full_rate && ingest_sched_alloc_req && !gnt_q && grant_wait_q < 0 &&
      grant_idx_q < grant_lines.size();
  assign gnt_next_value = (grant_idx_q < grant_lines.size()) ?
      grant_lines[grant_idx_q][GRANT_W-1:0] : '0;
  assign sched_ingest_alloc_gnt = gnt_q || gnt_now;
  assign {sched_ingest_alloc_slot, sched_ingest_alloc_seq, sched_ingest_alloc_bank} =
      gnt_q ? gnt_value_q : gnt_next_value;

  always @(posedge clk) begin
    if (!tb_rst_n) begin
      grant_idx_q  <= 0;
      grant_wait_q <= -1;
      gnt_q        <= 1'b0;
      gnt_value_q  <= '0;
    end else begin
      gnt_q <= 1'b0;
      if (gnt_now) begin
        grant_idx_q <= grant_idx_q + 1;
      end else if (ingest_sched_alloc_req && !gnt_q) begin
        if (grant_wait_q < 0 && !full_rate) begin
          grant_wait_q <= int'($urandom % 6);
        end else if (grant_wait_q <= 0) begin
          logic [GRANT_W-1:0] grant;
          if (grant_idx_q >= grant_lines.size()) begin
            fail("more packets than grants");
          end
          grant = grant_lines[grant_idx_q][GRANT_W-1:0];
          gnt_value_q <= grant;
          gnt_q <= 1'b1;
          grant_idx_q <= grant_idx_q + 1;
          grant_wait_q <= -1;
        end else begin
          grant_wait_q <= grant_wait_q - 1;
        end
      end
    end
  end

  // Check outputs with random backpressure
  int output_stalls;

  always @(posedge clk) begin
    if (!tb_rst_n) begin
      out_idx_q          <= 0;
      hdr_idx_q          <= 0;
      close_idx_q        <= 0;
      drift_ingest_ready <= 1'b0;
      output_stalls      <= 0;
    end else begin
      drift_ingest_ready <= full_rate || (($urandom % 8) < 6);
      if (ingest_drift_valid && !drift_ingest_ready) output_stalls <= output_stalls + 1;
      if (ingest_drift_valid && drift_ingest_ready) begin
        sdw_ing_smp_t expected;
        if (out_idx_q >= n_out) begin
          fail($sformatf("extra output beat %h", ingest_drift_smp));
        end
        expected = sdw_ing_smp_t'(out_lines[out_idx_q][$bits(sdw_ing_smp_t)-1:0]);
        if (ingest_drift_smp != expected) begin
          fail($sformatf(
               "output beat %0d: got %h expected %h", out_idx_q, ingest_drift_smp, expected));
        end
        if (ingest_drift_smp.eop) begin
          $display("ingest %s: marker %s at beat %0d", case_name, ingest_drift_smp.err.name(),
                   out_idx_q);
        end
        out_idx_q <= out_idx_q + 1;
      end
      if (ingest_sched_hdr_valid) begin
        if (hdr_idx_q + hdr_skip_q >= n_hdr) begin
          fail("extra header event");
        end
        if (ingest_sched_hdr != sdw_hdr_evt_t'(hdr_lines[hdr_idx_q+hdr_skip_q][$bits(
                sdw_hdr_evt_t
            )-1:0])) begin
          fail($sformatf(
               "header event %0d: got %h expected %h",
               hdr_idx_q,
               ingest_sched_hdr,
               hdr_lines[hdr_idx_q+hdr_skip_q][$bits(
                   sdw_hdr_evt_t
               )-1:0]
               ));
        end
        hdr_idx_q <= hdr_idx_q + 1;
      end
      if (ingest_sched_close_valid) begin
        if (close_idx_q + close_skip_q >= n_close) begin
          fail("extra close event");
        end
        if (ingest_sched_close_slot != close_lines[close_idx_q+close_skip_q][JOB_W-1:0]) begin
          fail($sformatf(
               "close event %0d: got %0d expected %0d",
               close_idx_q,
               ingest_sched_close_slot,
               close_lines[close_idx_q+close_skip_q][JOB_W-1:0]
               ));
        end
        close_idx_q <= close_idx_q + 1;
      end
    end
  end

  // Run every other packet at full rate and count its stalls after its grant
  // Until the grant the port stage and the output buffer can still hold beats of the packet
  // before, which drift may have held back, so the count starts once the first beat has left the
  // stage.
  logic port_first_q;
  logic full_granted_q;

  assign full_rate = packet_q[0];

  always @(posedge clk) begin
    if (!tb_rst_n || !rst_n) begin
      port_first_q   <= 1'b1;
      full_granted_q <= 1'b0;
    end else begin
      if (s_axis_tvalid && s_axis_tready) begin
        port_first_q <= s_axis_tlast;
      end
      if (s_axis_tvalid && s_axis_tready && s_axis_tlast) begin
        full_granted_q <= 1'b0;
      end else if (full_rate && !port_first_q && dut.accept && dut.first_beat) begin
        full_granted_q <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!tb_rst_n) begin
      full_beats_q  <= 0;
      full_stalls_q <= 0;
    end else if (full_rate && full_granted_q && s_axis_tvalid && drive_q == DRV_RUN) begin
      if (s_axis_tready) begin
        full_beats_q <= full_beats_q + 1;
      end else begin
        full_stalls_q <= full_stalls_q + 1;
      end
    end
  end

  // Finish or time out
  int cycle_q;
  int last_progress_q;
  int progress_q;
  int drain_q;
  int progress_sum;

  always @(posedge clk) begin
    if (!tb_rst_n) begin
      cycle_q         <= 0;
      last_progress_q <= 0;
      progress_q      <= 0;
      drain_q         <= 0;
    end else begin
      cycle_q <= cycle_q + 1;
      progress_sum = in_idx_q + out_idx_q + hdr_idx_q + close_idx_q + int'(drive_q);
      if (progress_sum != progress_q) begin
        progress_q      <= progress_sum;
        last_progress_q <= cycle_q;
      end else if (cycle_q - last_progress_q > int'(WATCHDOG)) begin
        fail($sformatf(
             "watchdog: no progress (beats %0d/%0d, out %0d/%0d, header %0d/%0d, close %0d/%0d)",
             in_idx_q,
             n_in,
             out_idx_q,
             n_out,
             hdr_idx_q,
             n_hdr,
             close_idx_q,
             n_close
             ));
      end
      if (drive_q == DRV_DONE && out_idx_q == n_out && hdr_idx_q + hdr_skip_q == n_hdr && close_idx_q + close_skip_q == n_close) begin
        drain_q <= drain_q + 1;
        if (drain_q == int'(DRAIN_CYCLES)) begin
          if (grant_idx_q != grant_lines.size()) begin
            fail($sformatf("%0d grants used of %0d", grant_idx_q, grant_lines.size()));
          end
          $display("ingest %s: %0d beats in, %0d out, %0d packets in %0d cycles", case_name, n_in,
                   n_out, n_close, cycle_q);
          $display("ingest %s: full-rate packets took %0d beats with %0d stall cycles", case_name,
                   full_beats_q, full_stalls_q);
          if (full_stalls_q != 0) begin
            fail("a full-rate packet stalled after its first beat");
          end
          $display("ingest %s: %0d cycles with an output beat waiting on drift", case_name,
                   output_stalls);
          $display("TEST PASSED ingest %s", case_name);
          $finish;
        end
      end
    end
  end

endmodule
