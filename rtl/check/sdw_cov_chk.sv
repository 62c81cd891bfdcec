// Covariance unit checker

module sdw_cov_chk
  import sdw_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          sched_all_abort,
    input logic                          drift_cov_valid,
    input logic                          cov_drift_ready,
    input sdw_cal_smp_t                  drift_cov_smp,
    input logic                          cov_rvt_valid,
    input logic                          rvt_cov_ready,
    input sdw_cov_beat_t                 cov_rvt_beat,
    input logic                          cov_sched_end_valid,
    input sdw_end_evt_t                  cov_sched_end,
    input logic                          issue,
    input logic          [   ELEM_W-1:0] row_q,
    input logic                          issue_first,
    input logic                          err_pop,
    input logic                          ok_start,
    input logic                          first_pending_q,
    input logic          [COV_ACC_W-1:0] diag_or,
    input logic          [          1:0] wr_buffer,
    input logic          [          1:0] rd_buffer,
    input logic          [          3:0] snap_busy_q,
    input logic          [   SNAP_W-1:0] head_n_snap
);

  localparam int unsigned PASS_LANES = 4;
  localparam int unsigned PASS_STEPS = N_UPPER / PASS_LANES;
  localparam int unsigned SINCE_W = 8;
  localparam int signed ZERO_EXP = -int'(MANT_LEAD_BIT);
  localparam logic signed [MANT_W-1:0] MANT_MAX = MANT_W'(1 << (MANT_LEAD_BIT + 1));
  localparam logic signed [MANT_W-1:0] MANT_MIN = -MANT_MAX;
  localparam logic signed [MANT_W-1:0] LEAD_MIN = MANT_W'(1 << MANT_LEAD_BIT);
  localparam int unsigned EVT_W = 8;
  localparam logic [ELEM_W-1:0] LAST_ROW_CHK = ELEM_W'(N_ELEM - 1);
  localparam int unsigned SWEEP_POS_W = $clog2(SWEEP_DUAL);

  // Diagonal lanes of every beat
  function automatic logic [MAT_BEATS-1:0][MAT_LANES-1:0] diag_mask();
    logic [MAT_BEATS-1:0][MAT_LANES-1:0] mask;
    int unsigned k;
    mask = '0;
    for (int unsigned e = 0; e < N_ELEM; e++) begin
      k = N_ELEM * e - (e * (e - 1)) / 2;
      mask[k/MAT_LANES][k%MAT_LANES] = 1'b1;
    end
    return mask;
  endfunction

  localparam logic [MAT_BEATS-1:0][MAT_LANES-1:0] DIAG = diag_mask();

  // Pass step that reads the last entry of each row
  function automatic logic [N_ELEM-1:0][SINCE_W-1:0] row_read_steps();
    logic [N_ELEM-1:0][SINCE_W-1:0] steps;
    for (int unsigned r = 0; r < N_ELEM; r++) begin
      steps[r] = SINCE_W'((N_ELEM * r - (r * (r - 1)) / 2 + (N_ELEM - 1 - r)) / PASS_LANES);
    end
    return steps;
  endfunction

  localparam logic [N_ELEM-1:0][SINCE_W-1:0] ROW_READ_STEP = row_read_steps();

  logic in_fire;
  logic out_fire;
  logic in_eop;
  logic in_sample;
  logic in_pol;
  logic [N_POL-1:0][ELEM_W:0] fill_q;
  logic [N_POL-1:0][N_ELEM-1:0] seen_q;
  logic [SNAP_W:0] snaps_q;
  logic [3:0][N_ELEM-1:0] buffer_mask_q;
  logic [3:0] buffer_mixed_q;
  logic [SNAP_W:0] passes_q;
  logic pkt_open_q;
  sdw_job_tag_t pkt_tag_q;
  logic expect_first_q;
  logic [EVT_W-1:0] eops_q;
  logic [EVT_W-1:0] goods_q;
  logic [MAT_BEAT_W-1:0] next_beat_q;
  logic signed [MANT_W-1:0] diag_max_q;
  logic pass_open_q;
  logic [SINCE_W-1:0] since_start_q;
  logic nonzero_q;
  sdw_job_tag_t first_tag_q;
  logic [EXP_W-1:0] first_exp_q;
  logic [SNAP_W-1:0] first_n_snap_q;
  logic signed [MANT_W-1:0] beat_diag_max;
  logic beat_nonzero;
  logic beat_in_range;
  logic beat_diag_ok;
  logic signed [MANT_W-1:0] matrix_diag_max;

  assign in_fire = drift_cov_valid && cov_drift_ready && !sched_all_abort;
  assign out_fire = cov_rvt_valid && rvt_cov_ready && !sched_all_abort;
  assign in_eop = in_fire && drift_cov_smp.eop;
  assign in_sample = in_fire && !drift_cov_smp.eop;
  assign in_pol = drift_cov_smp.pol;

  // Check both streams
  sdw_stream_chk #(
      .W($bits(sdw_cal_smp_t))
  ) u_in_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .abort  (sched_all_abort),
      .valid  (drift_cov_valid),
      .ready  (cov_drift_ready),
      .payload(drift_cov_smp)
  );

  sdw_stream_chk #(
      .W($bits(sdw_cov_beat_t))
  ) u_out_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .abort  (sched_all_abort),
      .valid  (cov_rvt_valid),
      .ready  (rvt_cov_ready),
      .payload(cov_rvt_beat)
  );

  // Track the snapshots of each polarization of the incoming packet
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q  <= '0;
      seen_q  <= '0;
      snaps_q <= '0;
    end else if (sched_all_abort || in_eop) begin
      fill_q  <= '0;
      seen_q  <= '0;
      snaps_q <= '0;
    end else if (in_sample) begin
      if (fill_q[in_pol] == (ELEM_W + 1)'(N_ELEM - 1)) begin
        fill_q[in_pol] <= '0;
        seen_q[in_pol] <= '0;
        snaps_q        <= snaps_q + 1'b1;
      end else begin
        fill_q[in_pol] <= fill_q[in_pol] + 1'b1;
        seen_q[in_pol] <= seen_q[in_pol] | (N_ELEM'(1) << drift_cov_smp.elem);
      end
    end
  end

  // Record what each snapshot buffer holds
  always_ff @(posedge clk) begin
    if (in_sample) begin
      if (fill_q[in_pol] == '0) begin
        buffer_mask_q[wr_buffer]  <= N_ELEM'(1) << drift_cov_smp.elem;
        buffer_mixed_q[wr_buffer] <= (wr_buffer[1] != in_pol);
      end else begin
        buffer_mask_q[wr_buffer] <= buffer_mask_q[wr_buffer] | (N_ELEM'(1) << drift_cov_smp.elem);
        if (wr_buffer[1] != in_pol) begin
          buffer_mixed_q[wr_buffer] <= 1'b1;
        end
      end
    end
  end

  a_buffer_free :
  assert property (@(posedge clk) disable iff (!rst_n) in_sample |-> !snap_busy_q[wr_buffer])
  else $error("sample written into a buffer that waits for its pass");

  // Start a pass only on 16 distinct elements of one polarization
  a_pass_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue && (row_q == '0) |-> snap_busy_q[rd_buffer] && (buffer_mask_q[rd_buffer] == '1) &&
          !buffer_mixed_q[rd_buffer])
  else
    $error(
        "pass started on buffer %0d without 16 distinct elements of its polarization", rd_buffer
    );

  a_pass_buffer_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue && (row_q != '0) |-> rd_buffer == $past(
      rd_buffer
  ))
  else $error("buffer changed within a pass");

  // Lose no snapshot between the input and the marker
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passes_q <= '0;
    end else if (sched_all_abort || err_pop || ok_start) begin
      passes_q <= '0;
    end else if (issue && (row_q == LAST_ROW_CHK)) begin
      passes_q <= passes_q + 1'b1;
    end
  end

  a_passes_at_marker :
  assert property (@(posedge clk) disable iff (!rst_n)
      ok_start |-> passes_q == (SNAP_W + 1)'(head_n_snap))
  else $error("good marker after %0d passes, %0d snapshots due", passes_q, head_n_snap);

  // Classify the polarization order of every 32 samples of a dual packet
  logic [SWEEP_POS_W-1:0] sweep_pos_q;
  logic                   sweep_dual_q;
  logic                   sweep_first_pol_q;
  logic                   sweep_prev_pol_q;
  logic                   sweep_alternate_q;
  logic                   sweep_blocks_q;
  logic                   sweep_end;
  logic                   sweep_alternate;
  logic                   sweep_blocks;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_pos_q <= '0;
    end else if (sched_all_abort || in_eop) begin
      sweep_pos_q <= '0;
    end else if (in_sample) begin
      sweep_pos_q <= sweep_pos_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (in_sample) begin
      sweep_prev_pol_q <= in_pol;
      if (sweep_pos_q == '0) begin
        sweep_first_pol_q <= in_pol;
        sweep_dual_q      <= in_pol;
        sweep_alternate_q <= 1'b1;
        sweep_blocks_q    <= 1'b1;
      end else begin
        sweep_dual_q <= sweep_dual_q || in_pol;
        if (in_pol == sweep_prev_pol_q) begin
          sweep_alternate_q <= 1'b0;
        end
        if (in_pol != (sweep_first_pol_q ^ sweep_pos_q[SWEEP_POS_W-1])) begin
          sweep_blocks_q <= 1'b0;
        end
      end
    end
  end

  assign sweep_end = in_sample && (sweep_pos_q == '1) && (sweep_dual_q || in_pol);
  assign sweep_alternate = sweep_alternate_q && (in_pol != sweep_prev_pol_q);
  assign sweep_blocks = sweep_blocks_q && (in_pol == !sweep_first_pol_q);

  // Map orders and buffer occupancy
  c_dual_blocks :
  cover property (@(posedge clk) disable iff (!rst_n) sweep_end && sweep_blocks);

  c_dual_alternate :
  cover property (@(posedge clk) disable iff (!rst_n) sweep_end && sweep_alternate);

  c_dual_mixed :
  cover property (@(posedge clk) disable iff (!rst_n) sweep_end && !sweep_blocks && !sweep_alternate);

  c_pol_buffers_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      (snap_busy_q[1:0] == 2'b11) || (snap_busy_q[3:2] == 2'b11));

  c_both_pols_pending :
  cover property (@(posedge clk) disable iff (!rst_n)
      (snap_busy_q[1:0] != '0) && (snap_busy_q[3:2] != '0));

  c_refused_sample :
  cover property (@(posedge clk) disable iff (!rst_n)
      drift_cov_valid && !cov_drift_ready && !drift_cov_smp.eop);

  // Report the dual cover points of the run
  int hits_blocks = 0;
  int hits_alternate = 0;
  int hits_mixed = 0;
  int hits_pol_full = 0;
  int hits_both_pending = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      hits_blocks <= hits_blocks + int'(sweep_end && sweep_blocks);
      hits_alternate <= hits_alternate + int'(sweep_end && sweep_alternate);
      hits_mixed <= hits_mixed + int'(sweep_end && !sweep_blocks && !sweep_alternate);
      hits_pol_full <= hits_pol_full +
          int'((snap_busy_q[1:0] == 2'b11) || (snap_busy_q[3:2] == 2'b11));
      hits_both_pending <= hits_both_pending +
          int'((snap_busy_q[1:0] != '0) && (snap_busy_q[3:2] != '0));
    end
  end

  final begin
    $display("cov checker: dual sweeps blocks %0d, alternate %0d, mixed %0d", hits_blocks,
             hits_alternate, hits_mixed);
    $display(
        "cov checker: cycles with both buffers of a polarization full %0d, with both polarizations pending %0d",
        hits_pol_full, hits_both_pending);
  end

  // Keep one job tag across a packet
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pkt_open_q <= 1'b0;
    end else if (sched_all_abort || in_eop) begin
      pkt_open_q <= 1'b0;
    end else if (in_fire) begin
      pkt_open_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (in_fire && !pkt_open_q) begin
      pkt_tag_q <= drift_cov_smp.tag;
    end
  end

  a_packet_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_fire && pkt_open_q |-> drift_cov_smp.tag == pkt_tag_q)
  else $error("job tag changed within a packet");

  a_elem_once :
  assert property (@(posedge clk) disable iff (!rst_n) in_sample |-> !seen_q[in_pol][drift_cov_smp.elem])
  else $error("element repeated within a snapshot of one polarization");

  a_good_marker_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_eop && (drift_cov_smp.err == ST_OK) |-> (fill_q == '0) &&
          (snaps_q == (SNAP_W + 1)'(drift_cov_smp.n_snap)))
  else $error("good marker after a partial snapshot or with a wrong n_snap");

  // Count markers against end events and matrices
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eops_q  <= '0;
      goods_q <= '0;
    end else if (sched_all_abort) begin
      eops_q  <= '0;
      goods_q <= '0;
    end else begin
      eops_q <= eops_q + EVT_W'(in_eop) - EVT_W'(cov_sched_end_valid);
      goods_q <= goods_q + EVT_W'(in_eop && (drift_cov_smp.err == ST_OK)) -
          EVT_W'(out_fire && cov_rvt_beat.last);
    end
  end

  a_end_has_marker :
  assert property (@(posedge clk) disable iff (!rst_n) cov_sched_end_valid |-> (eops_q != '0))
  else $error("end event without a marker");

  a_matrix_has_marker :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_fire && cov_rvt_beat.last |-> (goods_q != '0))
  else $error("matrix without a good marker");

  a_end_known :
  assert property (@(posedge clk) disable iff (!rst_n) cov_sched_end_valid |-> !$isunknown(
      cov_sched_end
  ))
  else $error("end event payload is X");

  a_quiet_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_all_abort |=> !cov_rvt_valid && !cov_sched_end_valid)
  else $error("output after abort");

  // Load the first snapshot of a packet instead of adding it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_first_q <= 1'b1;
    end else if (sched_all_abort || err_pop || ok_start) begin
      expect_first_q <= 1'b1;
    end else if (issue && (row_q == '0)) begin
      expect_first_q <= 1'b0;
    end
  end

  a_first_row0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue && (row_q == '0) |-> issue_first == expect_first_q)
  else $error("snapshot load flag wrong at row 0");

  a_first_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue && (row_q != '0) |-> issue_first == $past(
      issue_first
  ))
  else $error("load flag changed within a snapshot");

  // Count cycles from the start of the normalization pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_open_q   <= 1'b0;
      since_start_q <= '0;
    end else if (sched_all_abort) begin
      pass_open_q   <= 1'b0;
      since_start_q <= '0;
    end else if (ok_start) begin
      pass_open_q   <= 1'b1;
      since_start_q <= SINCE_W'(1);
    end else if (pass_open_q) begin
      since_start_q <= since_start_q + 1'b1;
      if (since_start_q > SINCE_W'(PASS_STEPS + 1)) begin
        pass_open_q <= 1'b0;
      end
    end
  end

  // Keep the next packet behind the normalization read. A row issued in cycle c
  // is written back at the end of c+2, and step s is read at the end of cycle
  // s+1 after the good marker.
  a_norm_lead :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue && pass_open_q |-> since_start_q + SINCE_W'(1) >= ROW_READ_STEP[row_q])
  else $error("row issued before the normalization pass was ahead");

  // Diagonal sums are never negative at a good marker
  a_diag_nonneg :
  assert property (@(posedge clk) disable iff (!rst_n)
      ok_start && !first_pending_q |-> !diag_or[COV_ACC_W-1])
  else $error("negative diagonal sum");

  // Check every output beat against the mantissa rules
  always_comb begin
    beat_diag_max = '0;
    beat_nonzero  = 1'b0;
    beat_in_range = 1'b1;
    beat_diag_ok  = 1'b1;
    for (int l = 0; l < MAT_LANES; l++) begin
      logic signed [MANT_W-1:0] re;
      logic signed [MANT_W-1:0] im;
      re = cov_rvt_beat.re[l];
      im = cov_rvt_beat.im[l];
      beat_nonzero = beat_nonzero || (re != '0) || (im != '0);
      beat_in_range = beat_in_range && (re >= MANT_MIN) && (re <= MANT_MAX) && (im >= MANT_MIN) &&
          (im <= MANT_MAX);
      if (DIAG[cov_rvt_beat.beat][l]) begin
        beat_diag_ok = beat_diag_ok && (re >= 0) && (im == '0);
        if (re > beat_diag_max) begin
          beat_diag_max = re;
        end
      end
    end
  end

  assign matrix_diag_max = (cov_rvt_beat.beat == '0) ? beat_diag_max :
      ((beat_diag_max > diag_max_q) ? beat_diag_max : diag_max_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_beat_q <= '0;
    end else if (sched_all_abort) begin
      next_beat_q <= '0;
    end else if (out_fire) begin
      next_beat_q <= cov_rvt_beat.last ? '0 : next_beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (out_fire) begin
      diag_max_q <= matrix_diag_max;
      nonzero_q  <= ((cov_rvt_beat.beat == '0) ? 1'b0 : nonzero_q) || beat_nonzero;
      if (cov_rvt_beat.beat == '0) begin
        first_tag_q    <= cov_rvt_beat.tag;
        first_exp_q    <= cov_rvt_beat.exponent;
        first_n_snap_q <= cov_rvt_beat.n_snap;
      end
    end
  end

  a_beat_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_fire |-> (cov_rvt_beat.beat == next_beat_q) &&
          (cov_rvt_beat.last == (cov_rvt_beat.beat == MAT_BEAT_W'(MAT_BEATS - 1))))
  else $error("matrix beats out of order");

  a_beat_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_fire && (cov_rvt_beat.beat != '0) |-> (cov_rvt_beat.tag == first_tag_q) &&
          (cov_rvt_beat.exponent == first_exp_q) &&
          (cov_rvt_beat.n_snap == first_n_snap_q))
  else $error("matrix header changed between beats");

  a_mant_range :
  assert property (@(posedge clk) disable iff (!rst_n) out_fire |-> beat_in_range)
  else $error("mantissa outside [-2^22, 2^22]");

  a_diag_lane :
  assert property (@(posedge clk) disable iff (!rst_n) out_fire |-> beat_diag_ok)
  else $error("negative or complex diagonal mantissa");

  a_exponent :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_fire && cov_rvt_beat.last |-> ((matrix_diag_max >= LEAD_MIN) &&
          (matrix_diag_max <= MANT_MAX)) || (!nonzero_q && !beat_nonzero &&
          (cov_rvt_beat.exponent == EXP_W'(ZERO_EXP))))
  else $error("largest diagonal not normalized to the lead bit");

endmodule

bind sdw_cov sdw_cov_chk u_sdw_cov_chk (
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
    .cov_sched_end      (cov_sched_end),
    .issue              (issue),
    .row_q              (row_q),
    .issue_first        (issue_first),
    .err_pop            (err_pop),
    .ok_start           (ok_start),
    .first_pending_q    (first_pending_q),
    .diag_or            (diag_or),
    .wr_buffer          (wr_buffer),
    .rd_buffer          (rd_buffer),
    .snap_busy_q        (snap_busy_q),
    .head_n_snap        (head.n_snap)
);
