// Context merge and write-back

module sdw_ctx_merge
  import sdw_pkg::*;
#(
    parameter  int unsigned MATRIX_N = N_ELEM,
    localparam int unsigned TRACE_W  = MANT_W + 5,
    localparam int unsigned ENTRIES  = MATRIX_N * (MATRIX_N + 1) / 2,
    localparam int unsigned BEATS    = (ENTRIES + MAT_LANES - 1) / MAT_LANES
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  logic                                                      sched_all_abort,
    input  logic                                                      merge_start,
    input  logic         [CTX_INDEX_W-1:0]                            merge_index,
    input  logic                                                      merge_merge,
    input  logic                                                      merge_solve,
    input  logic         [   FORGET_W-1:0]                            merge_forget,
    input  logic         [    COUNT_W-1:0]                            merge_count,
    input  logic         [    SCALE_W-1:0]                            merge_scale,
    input  sdw_job_tag_t                                              merge_tag,
    input  logic signed  [      EXP_W-1:0]                            packet_exponent,
    input  logic signed  [    TRACE_W-1:0]                            packet_trace,
    input  logic         [      BEATS-1:0][MAT_LANES-1:0][MANT_W-1:0] packet_entries,
    input  logic                                                      read_issue,
    input  logic         [CTX_INDEX_W-1:0]                            read_index,
    output logic                                                      read_ok,
    output logic                                                      packet_free,
    output logic                                                      back_busy,
    output logic         [CTX_INDEX_W-1:0]                            back_index,
    output logic                                                      write_last,
    output logic                                                      written,
    output logic                                                      drop_back_valid,
    output logic         [CTX_INDEX_W-1:0]                            drop_back_index,
    output logic                                                      ctx_jac_valid,
    input  logic                                                      jac_ctx_ready,
    output sdw_jac_in_t                                               ctx_jac_beat
);

  localparam int unsigned RAM_W = 256;
  localparam int unsigned N_DIAG = MATRIX_N;
  localparam int unsigned ZSUM_ENTRIES = (CTX_ZSUM_W + MANT_W - 1) / MANT_W;
  localparam int unsigned GROUPS =
      (ENTRIES + ZSUM_ENTRIES + CTX_GROUP_ENTRIES - 1) / CTX_GROUP_ENTRIES;
  localparam int unsigned BEAT_W = (BEATS > 1) ? $clog2(BEATS) : 1;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned SUM_W = MANT_W + CTX_GUARD + 2;
  localparam int unsigned ZLANE_W = CTX_ZSUM_W + 1;
  localparam int unsigned ZSUM_LSB = (ENTRIES - (GROUPS - 1) * CTX_GROUP_ENTRIES) * MANT_W;
  localparam int unsigned SMIN_LSB = 192;
  localparam int unsigned SMAX_LSB = SMIN_LSB + SCALE_W;
  localparam int unsigned EXP_LSB = 240;
  localparam int unsigned DIAG_ISSUE = (N_DIAG + MAT_LANES - 1) / MAT_LANES;
  localparam int unsigned SUM_LAT = 4;
  localparam int unsigned RESULT_LAT = 6;
  localparam int unsigned TRACE_LEVELS = $clog2(N_DIAG);
  localparam int unsigned QUOT_W = SCALE_W + 1;
  localparam int unsigned DIV_W = CTX_ZSUM_W + 2;
  localparam int unsigned STEP_W = 5;
  localparam int unsigned LEAD_BIT = MANT_LEAD_BIT;
  localparam int unsigned HALF_W = (TRACE_W - 1) / 2;
  localparam logic signed [EXP_W+1:0] EXP_HIGH = (EXP_W + 2)'((1 << (EXP_W - 1)) - 1);
  localparam logic signed [EXP_W+1:0] EXP_LOW = -EXP_HIGH - 1;
  localparam logic signed [EXP_W+1:0] GUARD_SIGNED = (EXP_W + 2)'(CTX_GUARD);

  typedef enum logic [2:0] {
    M_IDLE,
    M_PREP,
    M_DIAG,
    M_ENTRY,
    M_TRACE,
    M_DIVIDE,
    M_WRITE
  } merge_state_e;

  // Entry index of diagonal i
  function automatic int unsigned diag_index(input int unsigned i);
    return MATRIX_N * i - (i * (i - 1)) / 2;
  endfunction

  // Write-back beat in which group g is complete
  function automatic int unsigned group_beat(input int unsigned g);
    int unsigned last;
    last = g * CTX_GROUP_ENTRIES + CTX_GROUP_ENTRIES - 1;
    if (last > ENTRIES - 1) last = ENTRIES - 1;
    return last / MAT_LANES;
  endfunction

  // Flag the beats that complete a group
  function automatic logic beat_writes(input logic [STEP_W-1:0] beat);
    logic writes;
    writes = 1'b0;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      if (beat == STEP_W'(group_beat(g))) writes = 1'b1;
    end
    return writes;
  endfunction

  merge_state_e state_q;
  logic [STEP_W-1:0] step_q;

  // Job held for the merge and write-back
  logic [CTX_INDEX_W-1:0] index_q;
  logic merge_q;
  logic solve_q;
  logic [FORGET_W-1:0] forget_q;
  logic [COUNT_W-1:0] count_q;
  logic [SCALE_W-1:0] scale_in_q;
  sdw_job_tag_t tag_q;
  logic signed [EXP_W-1:0] packet_exponent_q;
  logic signed [TRACE_W-1:0] packet_trace_q;
  logic forward_q;

  // Alignment and normalization
  logic [SHIFT_W-1:0] align_context_q;
  logic [SHIFT_W-1:0] align_packet_q;
  logic signed [EXP_W:0] aligned_exponent_q;
  logic [CTX_ZSUM_W-1:0] packet_zsum_q;
  logic [TRACE_W-2:0] trace_clamped_q;
  logic [TRACE_W-1-HALF_W+SCALE_W-1:0] zsum_high_q;
  logic [HALF_W+SCALE_W-1:0] zsum_low_q;
  logic [SUM_W-1:0] lead_or_q;
  logic signed [5:0] norm_q;
  logic signed [EXP_W-1:0] new_exponent_q;

  // Merge buffer
  logic [BEATS-1:0][MAT_LANES-1:0][MANT_W-1:0] wbuf_q;
  logic signed [EXP_W-1:0] wbuf_exponent_q;
  logic [CTX_ZSUM_W-1:0] wbuf_zsum_q;
  logic [SCALE_W-1:0] wbuf_smin_q;
  logic [SCALE_W-1:0] wbuf_smax_q;
  logic wbuf_valid_q;

  // Trace tree and divider
  logic signed [TRACE_LEVELS:0][N_DIAG-1:0][TRACE_W-1:0] trace_tree_q;
  logic [DIV_W-1:0] remainder_q;
  logic [DIV_W-1:0] divisor_q;
  logic [QUOT_W-1:0] quotient_q;
  logic scale_saturate_q;
  logic scale_keep_q;
  logic [SCALE_W-1:0] scale_q;
  logic [SCALE_W-1:0] spread_q;

  // Write-back stream
  logic no_jac_q;
  logic advance;
  logic started;

  // Matrix RAMs
  logic [GROUPS-1:0] ram_ce;
  logic [GROUPS-1:0] ram_we;
  logic [CTX_INDEX_W-1:0] ram_addr;
  logic [GROUPS-1:0][RAM_W-1:0] ram_wdata;
  logic [GROUPS-1:0][RAM_W-1:0] ram_rdata;
  logic [BEATS*MAT_LANES-1:0][MANT_W-1:0] ram_entry;
  logic [BEATS-1:0][MAT_LANES-1:0][MANT_W-1:0] ram_beat;
  logic [BEAT_W-1:0] issue_beat;
  logic signed [EXP_W-1:0] ram_exponent;
  logic [CTX_ZSUM_W-1:0] ram_zsum;
  logic [SCALE_W-1:0] ram_smin;
  logic [SCALE_W-1:0] ram_smax;

  // Lanes
  logic lane_issue;
  logic diag_phase;
  logic [MAT_LANES-1:0][MANT_W-1:0] lane_context;
  logic [MAT_LANES-1:0][MANT_W-1:0] lane_packet;
  logic signed [MAT_LANES-1:0][SUM_W-1:0] lane_sum;
  logic signed [MAT_LANES-1:0][MANT_W-1:0] lane_result;
  logic [SUM_W-1:0] sum_or;
  logic zlane_issue;
  logic signed [ZLANE_W-1:0] zlane_result;
  logic [ZLANE_W+CTX_GUARD+1:0] zlane_sum;

  // Start-of-merge values
  logic signed [EXP_W-1:0] context_exponent;
  logic [CTX_ZSUM_W-1:0] context_zsum;
  logic [SCALE_W-1:0] context_smin;
  logic [SCALE_W-1:0] context_smax;
  logic signed [EXP_W:0] larger_exponent;
  logic [EXP_W:0] context_gap;
  logic [EXP_W:0] packet_gap;
  logic [$clog2(SUM_W)-1:0] lead_bit;
  logic signed [EXP_W+1:0] exponent_sum;

  // Sequence the merge
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= M_IDLE;
      step_q  <= '0;
    end else if (sched_all_abort && !started) begin
      state_q <= M_IDLE;
      step_q  <= '0;
    end else begin
      unique case (state_q)
        M_IDLE: begin
          if (merge_start) begin
            state_q <= M_PREP;
            step_q  <= '0;
          end
        end
        M_PREP: begin
          step_q <= step_q + 1'b1;
          if (step_q == STEP_W'(1)) begin
            state_q <= M_DIAG;
            step_q  <= '0;
          end
        end
        M_DIAG: begin
          step_q <= step_q + 1'b1;
          if (step_q == STEP_W'(DIAG_ISSUE + SUM_LAT)) begin
            state_q <= M_ENTRY;
            step_q  <= '0;
          end
        end
        M_ENTRY: begin
          step_q <= step_q + 1'b1;
          if (step_q == STEP_W'(BEATS - 1 + RESULT_LAT)) begin
            state_q <= M_TRACE;
            step_q  <= '0;
          end
        end
        M_TRACE: begin
          step_q <= step_q + 1'b1;
          if (step_q == STEP_W'(TRACE_LEVELS)) begin
            state_q <= M_DIVIDE;
            step_q  <= '0;
          end
        end
        M_DIVIDE: begin
          step_q <= step_q + 1'b1;
          if (step_q == STEP_W'(QUOT_W + 1)) begin
            state_q <= M_WRITE;
            step_q  <= '0;
          end
        end
        M_WRITE: begin
          if (advance) begin
            step_q <= step_q + 1'b1;
            if (step_q == STEP_W'(BEATS - 1)) begin
              state_q <= M_IDLE;
              step_q  <= '0;
            end
          end
        end
        default: state_q <= M_IDLE;
      endcase
    end
  end

  assign started = (state_q == M_WRITE) && (step_q != '0);
  assign back_busy = (state_q != M_IDLE);
  assign back_index = index_q;
  assign drop_back_valid = sched_all_abort && back_busy && !started;
  assign drop_back_index = index_q;

  // Capture the job
  always_ff @(posedge clk) begin
    if (state_q == M_IDLE && merge_start) begin
      index_q           <= merge_index;
      merge_q           <= merge_merge;
      solve_q           <= merge_solve;
      forget_q          <= merge_forget;
      count_q           <= merge_count;
      scale_in_q        <= merge_scale;
      tag_q             <= merge_tag;
      packet_exponent_q <= packet_exponent;
      packet_trace_q    <= packet_trace;
      forward_q         <= merge_merge && wbuf_valid_q && (merge_index == index_q);
    end
  end

  // Take the old context from the merge buffer or the RAM
  // The read data is used long after the read, with write-back writes in between, so this relies on
  // the RAM wrapper holding read data until the next read.
  assign context_exponent = forward_q ? wbuf_exponent_q : ram_exponent;
  assign context_zsum = forward_q ? wbuf_zsum_q : ram_zsum;
  assign context_smin = forward_q ? wbuf_smin_q : ram_smin;
  assign context_smax = forward_q ? wbuf_smax_q : ram_smax;
  assign larger_exponent = (merge_q && (context_exponent > packet_exponent_q)) ?
      (EXP_W + 1)'(context_exponent) : (EXP_W + 1)'(packet_exponent_q);
  assign context_gap = larger_exponent - (EXP_W + 1)'(context_exponent);
  assign packet_gap = larger_exponent - (EXP_W + 1)'(packet_exponent_q);

  // Align the exponents and form the packet scale term
  always_ff @(posedge clk) begin
    if (state_q == M_PREP && step_q == '0) begin
      aligned_exponent_q <= larger_exponent;
      align_context_q <= (context_gap > (EXP_W + 1)'(31)) ? SHIFT_W'(31) : SHIFT_W'(context_gap);
      align_packet_q <= (packet_gap > (EXP_W + 1)'(31)) ? SHIFT_W'(31) : SHIFT_W'(packet_gap);
      trace_clamped_q <= packet_trace_q[TRACE_W-1] ? '0 : packet_trace_q[TRACE_W-2:0];
    end
    if (state_q == M_PREP && step_q == STEP_W'(1)) begin
      zsum_high_q <= trace_clamped_q[TRACE_W-2:HALF_W] * scale_in_q;
      zsum_low_q  <= trace_clamped_q[HALF_W-1:0] * scale_in_q;
    end
    if (state_q == M_DIAG && step_q == '0) begin
      packet_zsum_q <= (CTX_ZSUM_W'(zsum_high_q) << HALF_W) + CTX_ZSUM_W'(zsum_low_q);
    end
  end

  // Issue the diagonal, then every beat, to the lanes
  assign diag_phase = (state_q == M_DIAG);
  assign lane_issue = (diag_phase && step_q < STEP_W'(DIAG_ISSUE)) ||
      (state_q == M_ENTRY && step_q < STEP_W'(BEATS));
  assign zlane_issue = (state_q == M_ENTRY) && (step_q == '0);

  assign issue_beat = (step_q < STEP_W'(BEATS)) ? BEAT_W'(step_q) : '0;

  for (genvar lane = 0; lane < MAT_LANES; lane++) begin : g_operand
    logic [DIAG_ISSUE-1:0][MANT_W-1:0] diag_context;
    logic [DIAG_ISSUE-1:0][MANT_W-1:0] diag_packet;

    // Pick the diagonal entry of each issue step, zero past the last diagonal
    for (genvar issue = 0; issue < DIAG_ISSUE; issue++) begin : g_diag
      if (issue * MAT_LANES + lane < N_DIAG) begin : g_used
        localparam int unsigned ENTRY = diag_index(issue * MAT_LANES + lane);

        assign diag_context[issue] = forward_q ? wbuf_q[ENTRY/MAT_LANES][ENTRY%MAT_LANES] :
            ram_entry[ENTRY];
        assign diag_packet[issue] = packet_entries[ENTRY/MAT_LANES][ENTRY%MAT_LANES];
      end else begin : g_spare
        assign diag_context[issue] = '0;
        assign diag_packet[issue]  = '0;
      end
    end

    always_comb begin
      if (diag_phase) begin
        lane_context[lane] = diag_context[0];
        lane_packet[lane]  = diag_packet[0];
        for (int issue = 1; issue < DIAG_ISSUE; issue++) begin
          if (step_q == STEP_W'(issue)) begin
            lane_context[lane] = diag_context[issue];
            lane_packet[lane]  = diag_packet[issue];
          end
        end
      end else begin
        lane_context[lane] = forward_q ? wbuf_q[issue_beat][lane] : ram_beat[issue_beat][lane];
        lane_packet[lane]  = packet_entries[issue_beat][lane];
      end
    end
  end

  for (genvar lane = 0; lane < MAT_LANES; lane++) begin : g_lane
    sdw_ctx_lane #(
        .IN_W (MANT_W),
        .OUT_W(MANT_W)
    ) u_lane (
        .clk               (clk),
        .lane_issue        (lane_issue),
        .lane_context      (lane_context[lane]),
        .lane_packet       (lane_packet[lane]),
        .lane_merge        (merge_q),
        .lane_forget       (forget_q),
        .lane_align_context(align_context_q),
        .lane_align_packet (align_packet_q),
        .lane_norm         (norm_q),
        .lane_sum          (lane_sum[lane]),
        .lane_result       (lane_result[lane])
    );
  end

  sdw_ctx_lane #(
      .IN_W (ZLANE_W),
      .OUT_W(ZLANE_W)
  ) u_zlane (
      .clk               (clk),
      .lane_issue        (zlane_issue),
      .lane_context      ({1'b0, context_zsum}),
      .lane_packet       ({1'b0, packet_zsum_q}),
      .lane_merge        (merge_q),
      .lane_forget       (forget_q),
      .lane_align_context(align_context_q),
      .lane_align_packet (align_packet_q),
      .lane_norm         (norm_q),
      .lane_sum          (zlane_sum),
      .lane_result       (zlane_result)
  );

  // Collect the leading ones of the positive diagonal sums
  always_comb begin
    sum_or = '0;
    for (int lane = 0; lane < MAT_LANES; lane++) begin
      if ($signed(lane_sum[lane]) > 0) sum_or = sum_or | lane_sum[lane];
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == M_PREP) begin
      lead_or_q <= '0;
    end else if (diag_phase && step_q >= STEP_W'(SUM_LAT) &&
                 step_q < STEP_W'(SUM_LAT + DIAG_ISSUE)) begin
      lead_or_q <= lead_or_q | sum_or;
    end
  end

  // Set the normalization shift from the largest diagonal
  always_comb begin
    lead_bit = '0;
    for (int bit_index = 0; bit_index < SUM_W; bit_index++) begin
      if (lead_or_q[bit_index]) lead_bit = ($clog2(SUM_W))'(bit_index);
    end
  end

  always_ff @(posedge clk) begin
    if (diag_phase && step_q == STEP_W'(DIAG_ISSUE + SUM_LAT)) begin
      norm_q <= (lead_or_q == '0) ? 6'(CTX_GUARD) : 6'(lead_bit) - 6'(LEAD_BIT);
    end
  end

  assign exponent_sum = (EXP_W + 2)'(aligned_exponent_q) - GUARD_SIGNED + (EXP_W + 2)'(norm_q);

  always_ff @(posedge clk) begin
    if (state_q == M_ENTRY && step_q == '0) begin
      if (exponent_sum > EXP_HIGH) begin
        new_exponent_q <= {1'b0, {(EXP_W - 1) {1'b1}}};
      end else if (exponent_sum < EXP_LOW) begin
        new_exponent_q <= {1'b1, {(EXP_W - 1) {1'b0}}};
      end else begin
        new_exponent_q <= EXP_W'(exponent_sum);
      end
    end
  end

  // Write merged beats into the merge buffer
  always_ff @(posedge clk) begin
    if (state_q == M_ENTRY && step_q >= STEP_W'(RESULT_LAT)) begin
      wbuf_q[step_q-STEP_W'(RESULT_LAT)] <= lane_result;
    end
    if (state_q == M_ENTRY && step_q == STEP_W'(RESULT_LAT)) begin
      wbuf_zsum_q <= CTX_ZSUM_W'(zlane_result);
    end
    if (state_q == M_TRACE && step_q == '0) begin
      wbuf_exponent_q <= new_exponent_q;
    end
  end

  // Widen the scale range by the job's channel scale
  always_ff @(posedge clk) begin
    if (state_q == M_PREP && step_q == '0) begin
      wbuf_smin_q <= (merge_q && context_smin < scale_in_q) ? context_smin : scale_in_q;
      wbuf_smax_q <= (merge_q && context_smax > scale_in_q) ? context_smax : scale_in_q;
    end
    if (state_q == M_PREP && step_q == STEP_W'(1)) begin
      spread_q <= wbuf_smax_q - wbuf_smin_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wbuf_valid_q <= 1'b0;
    end else if (state_q == M_IDLE && merge_start) begin
      wbuf_valid_q <= 1'b0;
    end else if (state_q == M_ENTRY && step_q == STEP_W'(BEATS - 1 + RESULT_LAT) &&
                 !sched_all_abort) begin
      wbuf_valid_q <= 1'b1;
    end
  end

  assign packet_free = (state_q == M_ENTRY) && (step_q == STEP_W'(BEATS - 1)) && !sched_all_abort;

  // Sum the merged diagonal
  for (genvar i = 0; i < N_DIAG; i++) begin : g_trace_leaf
    localparam int unsigned ENTRY = diag_index(i);

    always_ff @(posedge clk) begin
      if (state_q == M_TRACE) begin
        trace_tree_q[0][i] <= TRACE_W'(signed'(wbuf_q[ENTRY/MAT_LANES][ENTRY%MAT_LANES]));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == M_TRACE) begin
      for (int level = 1; level <= TRACE_LEVELS; level++) begin
        for (int i = 0; i < (N_DIAG >> level); i++) begin
          trace_tree_q[level][i] <= trace_tree_q[level-1][2*i] + trace_tree_q[level-1][2*i+1];
        end
      end
    end
  end

  // Divide the scale sum by the trace
  always_ff @(posedge clk) begin
    if (state_q == M_DIVIDE) begin
      if (step_q == '0) begin
        remainder_q <= DIV_W'({wbuf_zsum_q, 1'b0});
        divisor_q <= DIV_W'(trace_tree_q[TRACE_LEVELS][0]) << (QUOT_W - 1);
        quotient_q <= '0;
        scale_keep_q <= $signed(trace_tree_q[TRACE_LEVELS][0]) <= 0;
        scale_saturate_q <= (DIV_W + QUOT_W)'({wbuf_zsum_q, 1'b0}) >=
            ((DIV_W + QUOT_W)'(trace_tree_q[TRACE_LEVELS][0]) << QUOT_W);
      end else if (step_q <= STEP_W'(QUOT_W)) begin
        if (remainder_q >= divisor_q) begin
          remainder_q <= remainder_q - divisor_q;
          quotient_q  <= {quotient_q[QUOT_W-2:0], 1'b1};
        end else begin
          quotient_q <= {quotient_q[QUOT_W-2:0], 1'b0};
        end
        divisor_q <= divisor_q >> 1;
      end else begin
        if (scale_keep_q) begin
          scale_q <= scale_in_q;
        end else if (scale_saturate_q || (&quotient_q)) begin
          scale_q <= {SCALE_W{1'b1}};
        end else begin
          scale_q <= SCALE_W'((quotient_q + 1'b1) >> 1);
        end
      end
    end
  end

  // Stream the write-back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      no_jac_q <= 1'b0;
    end else if (state_q == M_IDLE) begin
      no_jac_q <= 1'b0;
    end else if (sched_all_abort && started) begin
      no_jac_q <= 1'b1;
    end
  end

  assign advance = (state_q == M_WRITE) && (!solve_q || no_jac_q || jac_ctx_ready);
  assign write_last = (state_q == M_WRITE) && (step_q == STEP_W'(BEATS - 1));
  assign written = advance && write_last;
  assign read_ok = !(advance && beat_writes(step_q));

  assign ctx_jac_valid = (state_q == M_WRITE) && solve_q && !no_jac_q;
  always_comb begin
    ctx_jac_beat          = '0;
    ctx_jac_beat.tag      = tag_q;
    ctx_jac_beat.beat     = MAT_BEAT_W'(step_q);
    ctx_jac_beat.last     = write_last;
    ctx_jac_beat.exponent = wbuf_exponent_q;
    ctx_jac_beat.count    = count_q;
    ctx_jac_beat.scale    = scale_q;
    ctx_jac_beat.spread   = spread_q;
    ctx_jac_beat.val      = wbuf_q[BEAT_W'(step_q)];
  end

  // Read and write the matrix words
  assign ram_addr = (|ram_we) ? index_q : read_index;

  for (genvar group = 0; group < GROUPS; group++) begin : g_matrix_ram
    assign ram_we[group] = advance && (step_q == STEP_W'(group_beat(group)));
    assign ram_ce[group] = ram_we[group] || read_issue;

    // Pack ten entries, and the scale sum and exponent in the last group
    for (genvar i = 0; i < CTX_GROUP_ENTRIES; i++) begin : g_pack
      localparam int unsigned ENTRY = group * CTX_GROUP_ENTRIES + i;
      if (ENTRY < ENTRIES) begin : g_entry
        assign ram_wdata[group][i*MANT_W+:MANT_W] = wbuf_q[ENTRY/MAT_LANES][ENTRY%MAT_LANES];
      end
    end

    if (group == GROUPS - 1) begin : g_last
      assign ram_wdata[group][RAM_W-1:ZSUM_LSB] = {
        {(RAM_W - EXP_LSB - EXP_W) {1'b0}},
        wbuf_exponent_q,
        {(EXP_LSB - SMAX_LSB - SCALE_W) {1'b0}},
        wbuf_smax_q,
        wbuf_smin_q,
        {(SMIN_LSB - ZSUM_LSB - CTX_ZSUM_W) {1'b0}},
        wbuf_zsum_q
      };
    end else begin : g_spare
      assign ram_wdata[group][RAM_W-1:CTX_GROUP_ENTRIES*MANT_W] = '0;
    end

    sdw_ram_sp #(
        .DEPTH(CTX_SETS * CTX_WAYS),
        .WIDTH(RAM_W)
    ) u_matrix_ram (
        .clk  (clk),
        .ce   (ram_ce[group]),
        .we   (ram_we[group]),
        .addr (ram_addr),
        .wdata(ram_wdata[group]),
        .rdata(ram_rdata[group])
    );

    for (genvar i = 0; i < CTX_GROUP_ENTRIES; i++) begin : g_entry
      if (group * CTX_GROUP_ENTRIES + i < ENTRIES) begin : g_used
        assign ram_entry[group*CTX_GROUP_ENTRIES+i] = ram_rdata[group][i*MANT_W+:MANT_W];
      end
    end
  end

  // Pad the last beat
  for (genvar i = ENTRIES; i < BEATS * MAT_LANES; i++) begin : g_pad
    assign ram_entry[i] = '0;
  end

  assign ram_beat = ram_entry;
  assign ram_exponent = ram_rdata[GROUPS-1][EXP_LSB+:EXP_W];
  assign ram_zsum = ram_rdata[GROUPS-1][ZSUM_LSB+:CTX_ZSUM_W];
  assign ram_smin = ram_rdata[GROUPS-1][SMIN_LSB+:SCALE_W];
  assign ram_smax = ram_rdata[GROUPS-1][SMAX_LSB+:SCALE_W];

endmodule
