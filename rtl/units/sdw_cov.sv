// Covariance accumulation and normalization

module sdw_cov
  import sdw_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  logic          sched_all_abort,
    // Samples from drift
    input  logic          drift_cov_valid,
    output logic          cov_drift_ready,
    input  sdw_cal_smp_t  drift_cov_smp,
    // Matrix beats to rvt
    output logic          cov_rvt_valid,
    input  logic          rvt_cov_ready,
    output sdw_cov_beat_t cov_rvt_beat,
    // End event to sched
    output logic          cov_sched_end_valid,
    output sdw_end_evt_t  cov_sched_end
);

  // Room for all four snapshot buffers and two markers
  localparam int unsigned QUEUE_DEPTH = 6;
  localparam int unsigned QUEUE_CNT_W = $clog2(QUEUE_DEPTH + 1);
  // Normalize four entries a cycle, half a beat, because a pass of 34 cycles
  // is far inside the budget and saves eight of the sixteen shifters
  localparam int unsigned PASS_LANES = 4;
  localparam int unsigned PASS_STEPS = N_UPPER / PASS_LANES;
  localparam int unsigned STEP_W = $clog2(PASS_STEPS);
  localparam int unsigned PARTS = MAT_LANES / PASS_LANES;
  localparam int unsigned PART_W = $clog2(PARTS);
  localparam int unsigned NORM_LEAD = norm_lead();
  localparam int unsigned LEAD_POS_W = $clog2(COV_ACC_W);
  localparam logic [ELEM_W-1:0] LAST_ROW = ELEM_W'(N_ELEM - 1);
  localparam logic [MAT_BEAT_W-1:0] LAST_BEAT = MAT_BEAT_W'(MAT_BEATS - 1);
  localparam logic [STEP_W-1:0] LAST_STEP = STEP_W'(PASS_STEPS - 1);
  localparam int unsigned N_BUF = 2 * N_POL;
  localparam int unsigned BUF_W = $clog2(N_BUF);

  // Pending snapshot or end-of-packet marker
  typedef struct packed {
    logic              eop;
    sdw_status_e       err;
    logic [SNAP_W-1:0] n_snap;
    sdw_job_tag_t      tag;
    logic [BUF_W-1:0]  buffer;
  } sdw_cov_token_t;

  logic                                         running_q;

  logic                                         in_fire;
  logic                                         in_sample;
  logic                                         in_pol;
  logic                                         snap_done;
  logic           [      N_POL-1:0]             wr_sel_q;
  logic           [      N_POL-1:0][ELEM_W-1:0] fill_q;
  logic           [      N_BUF-1:0]             snap_busy_q;
  logic           [      N_POL-1:0]             pol_free;
  logic           [      BUF_W-1:0]             wr_buffer;
  logic           [      BUF_W-1:0]             rd_buffer;
  logic                                         pass_done;

  logic                                         queue_in_ready;
  logic                                         queue_push;
  sdw_cov_token_t                               queue_in;
  logic                                         head_valid;
  sdw_cov_token_t                               head;
  logic                                         head_pop;
  logic           [QUEUE_CNT_W-1:0]             queue_count;

  logic           [     ELEM_W-1:0]             row_q;
  logic                                         first_pending_q;
  logic                                         snap_first_q;
  logic                                         lead_block;
  logic                                         issue;
  logic                                         issue_first;
  logic                                         err_pop;
  logic                                         ok_start;
  logic                                         array_busy;

  logic           [  COV_ACC_W-1:0]             diag_or;
  logic           [  COV_ACC_W-1:0]             lead_source;
  logic           [ LEAD_POS_W-1:0]             lead_pos;
  logic signed    [      EXP_W-1:0]             exp_next;
  logic signed    [      EXP_W-1:0]             exp_q;
  logic                                         zero_q;
  sdw_job_tag_t                                 out_tag_q;
  logic           [     SNAP_W-1:0]             out_n_snap_q;

  logic                                         pass_q;
  logic           [     STEP_W-1:0]             pass_step_q;
  logic signed    [  COV_ACC_W-1:0]             rd_re           [PASS_LANES];
  logic signed    [  COV_ACC_W-1:0]             rd_im           [PASS_LANES];
  logic                                         norm_valid_s1;
  logic           [     STEP_W-1:0]             norm_step_s1;
  logic signed    [  COV_ACC_W-1:0]             norm_re_s1      [PASS_LANES];
  logic signed    [  COV_ACC_W-1:0]             norm_im_s1      [PASS_LANES];
  logic           [ MAT_BEAT_W-1:0]             norm_beat;
  logic           [  MAT_LANES-1:0]             norm_lane_en;
  logic                                         norm_beat_done;

  logic           [  MAT_LANES-1:0][MANT_W-1:0] slot_re_q       [ MAT_BEATS];
  logic           [  MAT_LANES-1:0][MANT_W-1:0] slot_im_q       [ MAT_BEATS];
  logic           [ PASS_LANES-1:0][MANT_W-1:0] round_re;
  logic           [ PASS_LANES-1:0][MANT_W-1:0] round_im;
  logic                                         out_busy_q;
  logic           [   MAT_BEAT_W:0]             written_q;
  logic           [ MAT_BEAT_W-1:0]             out_ptr_q;
  logic                                         out_fire;

  logic                                         end_valid_q;
  sdw_end_evt_t                                 end_q;

  // Find the shortest lead that lets the pass read each row before the next
  // packet's row is written back, two cycles after its issue
  function automatic int unsigned norm_lead();
    int lead;
    lead = 0;
    for (int r = 0; r < int'(N_ELEM); r++) begin
      int last;
      last = int'(N_ELEM) * r - (r * (r - 1)) / 2 + (int'(N_ELEM) - 1 - r);
      if (last / int'(PASS_LANES) - r - 2 > lead) begin
        lead = last / int'(PASS_LANES) - r - 2;
      end
    end
    return int'(lead);
  endfunction

  // Scale one component to a mantissa, rounding halves up
  function automatic logic [MANT_W-1:0] shift_round(input logic signed [COV_ACC_W-1:0] value,
                                                    input logic signed [EXP_W-1:0] exponent);
    logic [MANT_W:0] half;
    if (exponent <= 0) begin
      return MANT_W'(value) << (-exponent);
    end
    half = (MANT_W + 1)'(value >>> (exponent - 1));
    return half[MANT_W:1] + MANT_W'(half[0]);
  endfunction

  // Leave reset one cycle before accepting
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // Find the free write buffer of each polarization
  for (genvar p = 0; p < N_POL; p++) begin : g_pol_free
    assign pol_free[p] = !snap_busy_q[{1'(p), wr_sel_q[p]}];
  end

  // Accept samples and markers
  // Ready follows the offered sample's polarization, so one polarization passes while the other's
  // buffers wait, and is low with no sample offered, so it never reads an empty FIFO's payload.
  assign in_pol = drift_cov_smp.pol;
  assign cov_drift_ready = running_q && queue_in_ready && drift_cov_valid &&
      (drift_cov_smp.eop || pol_free[in_pol]);
  assign in_fire = drift_cov_valid && cov_drift_ready && !sched_all_abort;
  assign in_sample = in_fire && !drift_cov_smp.eop;
  assign snap_done = in_sample && (fill_q[in_pol] == LAST_ROW);
  assign wr_buffer = {in_pol, wr_sel_q[in_pol]};
  assign rd_buffer = head.buffer;
  assign pass_done = issue && (row_q == LAST_ROW);

  // Count samples into the snapshot buffers of their polarization
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_sel_q    <= '0;
      fill_q      <= '0;
      snap_busy_q <= '0;
    end else if (sched_all_abort) begin
      wr_sel_q    <= '0;
      fill_q      <= '0;
      snap_busy_q <= '0;
    end else begin
      if (in_fire && drift_cov_smp.eop) begin
        fill_q <= '0;
      end else if (in_sample) begin
        fill_q[in_pol] <= fill_q[in_pol] + 1'b1;
      end
      if (snap_done) begin
        wr_sel_q[in_pol] <= !wr_sel_q[in_pol];
      end
      for (int b = 0; b < N_BUF; b++) begin
        if (snap_done && (wr_buffer == BUF_W'(b))) begin
          snap_busy_q[b] <= 1'b1;
        end else if (pass_done && (rd_buffer == BUF_W'(b))) begin
          snap_busy_q[b] <= 1'b0;
        end
      end
    end
  end

  // Queue completed snapshots and markers in arrival order
  assign queue_push      = in_fire && (drift_cov_smp.eop || snap_done);
  assign queue_in.eop    = drift_cov_smp.eop;
  assign queue_in.err    = drift_cov_smp.err;
  assign queue_in.n_snap = drift_cov_smp.n_snap;
  assign queue_in.tag    = drift_cov_smp.tag;
  assign queue_in.buffer = wr_buffer;

  sdw_fifo #(
      .T    (sdw_cov_token_t),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (sched_all_abort),
      .in_valid (queue_push),
      .in_ready (queue_in_ready),
      .in_data  (queue_in),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head),
      .count    (queue_count)
  );

  // Decide the head action
  assign lead_block = pass_q && (pass_step_q < STEP_W'(NORM_LEAD));
  assign issue = head_valid && !head.eop && !lead_block && !sched_all_abort;
  assign issue_first = (row_q == '0) ? first_pending_q : snap_first_q;
  assign err_pop = head_valid && head.eop && (head.err != ST_OK) && !sched_all_abort;
  assign ok_start = head_valid && head.eop && (head.err == ST_OK) && !array_busy && !out_busy_q &&
      !sched_all_abort;
  assign head_pop = pass_done || err_pop || ok_start;

  // Step rows and track the first snapshot of a packet
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_q           <= '0;
      first_pending_q <= 1'b1;
      snap_first_q    <= 1'b1;
    end else if (sched_all_abort) begin
      row_q           <= '0;
      first_pending_q <= 1'b1;
      snap_first_q    <= 1'b1;
    end else begin
      if (issue) begin
        row_q <= row_q + 1'b1;
      end
      if (issue && (row_q == '0)) begin
        snap_first_q    <= first_pending_q;
        first_pending_q <= 1'b0;
      end else if (err_pop || ok_start) begin
        first_pending_q <= 1'b1;
      end
    end
  end

  sdw_cov_array #(
      .READ_LANES(PASS_LANES)
  ) u_array (
      .clk         (clk),
      .rst_n       (rst_n),
      .clr         (sched_all_abort),
      .snap_wr_en  (in_sample),
      .snap_wr_sel (wr_buffer),
      .snap_wr_elem(drift_cov_smp.elem),
      .snap_wr_i   (drift_cov_smp.i),
      .snap_wr_q   (drift_cov_smp.q),
      .issue_valid (issue),
      .issue_sel   (rd_buffer),
      .issue_row   (row_q),
      .issue_first (issue_first),
      .busy        (array_busy),
      .diag_or     (diag_or),
      .rd_step     (pass_step_q),
      .rd_re       (rd_re),
      .rd_im       (rd_im)
  );

  // Find the leading one of the largest diagonal
  assign lead_source = first_pending_q ? '0 : diag_or;

  always_comb begin
    lead_pos = '0;
    for (int b = 0; b < COV_ACC_W; b++) begin
      if (lead_source[b]) begin
        lead_pos = LEAD_POS_W'(b);
      end
    end
  end

  assign exp_next = EXP_W'(signed'({1'b0, lead_pos})) - EXP_W'(MANT_LEAD_BIT);

  // Capture the matrix header at the good marker
  always_ff @(posedge clk) begin
    if (ok_start) begin
      exp_q        <= exp_next;
      zero_q       <= first_pending_q;
      out_tag_q    <= head.tag;
      out_n_snap_q <= head.n_snap;
    end
  end

  // Step the normalization pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_q        <= 1'b0;
      pass_step_q   <= '0;
      norm_valid_s1 <= 1'b0;
    end else if (sched_all_abort) begin
      pass_q        <= 1'b0;
      pass_step_q   <= '0;
      norm_valid_s1 <= 1'b0;
    end else begin
      norm_valid_s1 <= pass_q;
      if (ok_start) begin
        pass_q      <= 1'b1;
        pass_step_q <= '0;
      end else if (pass_q) begin
        pass_step_q <= pass_step_q + 1'b1;
        if (pass_step_q == LAST_STEP) begin
          pass_q <= 1'b0;
        end
      end
    end
  end

  // Register one step of accumulators
  always_ff @(posedge clk) begin
    if (pass_q) begin
      norm_step_s1 <= pass_step_q;
      norm_re_s1   <= rd_re;
      norm_im_s1   <= rd_im;
    end
  end

  // Round into the output buffer
  always_comb begin
    for (int l = 0; l < PASS_LANES; l++) begin
      round_re[l] = zero_q ? '0 : shift_round(norm_re_s1[l], exp_q);
      round_im[l] = zero_q ? '0 : shift_round(norm_im_s1[l], exp_q);
    end
  end

  // Place the step in its beat and lanes
  always_comb begin
    norm_beat = MAT_BEAT_W'(int'(norm_step_s1) >> PART_W);
    norm_beat_done = (int'(norm_step_s1) & (PARTS - 1)) == PARTS - 1;
    for (int l = 0; l < MAT_LANES; l++) begin
      norm_lane_en[l] = (l / PASS_LANES) == (int'(norm_step_s1) & (PARTS - 1));
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < MAT_LANES; l++) begin
      if (norm_valid_s1 && norm_lane_en[l]) begin
        slot_re_q[norm_beat][l] <= round_re[l%PASS_LANES];
        slot_im_q[norm_beat][l] <= round_im[l%PASS_LANES];
      end
    end
  end

  // Stream the output buffer
  assign out_fire = cov_rvt_valid && rvt_cov_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_busy_q <= 1'b0;
      written_q  <= '0;
      out_ptr_q  <= '0;
    end else if (sched_all_abort) begin
      out_busy_q <= 1'b0;
      written_q  <= '0;
      out_ptr_q  <= '0;
    end else begin
      if (ok_start) begin
        out_busy_q <= 1'b1;
      end else if (out_fire && (out_ptr_q == LAST_BEAT)) begin
        out_busy_q <= 1'b0;
      end
      if (out_fire && (out_ptr_q == LAST_BEAT)) begin
        written_q <= '0;
        out_ptr_q <= '0;
      end else begin
        if (norm_valid_s1 && norm_beat_done) begin
          written_q <= written_q + 1'b1;
        end
        if (out_fire) begin
          out_ptr_q <= out_ptr_q + 1'b1;
        end
      end
    end
  end

  assign cov_rvt_valid         = out_busy_q && ({1'b0, out_ptr_q} < written_q);
  assign cov_rvt_beat.tag      = out_tag_q;
  assign cov_rvt_beat.beat     = out_ptr_q;
  assign cov_rvt_beat.last     = (out_ptr_q == LAST_BEAT);
  assign cov_rvt_beat.exponent = exp_q;
  assign cov_rvt_beat.n_snap   = out_n_snap_q;
  assign cov_rvt_beat.re       = slot_re_q[out_ptr_q];
  assign cov_rvt_beat.im       = slot_im_q[out_ptr_q];

  // Report the end of every packet
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_valid_q <= 1'b0;
    end else if (sched_all_abort) begin
      end_valid_q <= 1'b0;
    end else begin
      end_valid_q <= err_pop || ok_start;
    end
  end

  always_ff @(posedge clk) begin
    if (err_pop || ok_start) begin
      end_q.slot   <= head.tag.slot;
      end_q.status <= head.err;
      end_q.n_snap <= head.n_snap;
    end
  end

  assign cov_sched_end_valid = end_valid_q;
  assign cov_sched_end       = end_q;

endmodule
