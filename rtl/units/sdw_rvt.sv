// Unitary real transform

module sdw_rvt
  import sdw_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  logic          sched_all_abort,
    // Complex matrix from cov
    input  logic          cov_rvt_valid,
    output logic          rvt_cov_ready,
    input  sdw_cov_beat_t cov_rvt_beat,
    // Real matrix to ctx
    output logic          rvt_ctx_valid,
    input  logic          ctx_rvt_ready,
    output sdw_mat_beat_t rvt_ctx_beat
);

  localparam int unsigned N_TERMS = 4;
  localparam int unsigned ENTRY_W = $clog2(N_UPPER);
  localparam int unsigned SUM_W = MANT_W + 2;
  localparam logic [MAT_BEAT_W-1:0] LAST_BEAT = MAT_BEAT_W'(MAT_BEATS - 1);

  // One signed term of an unhalved output sum
  typedef struct packed {
    logic               zero;
    logic               imag;
    logic               neg;
    logic [ENTRY_W-1:0] src;
  } sdw_rvt_term_t;

  // Matrix header carried beside each output beat
  typedef struct packed {
    sdw_job_tag_t            tag;
    logic signed [EXP_W-1:0] exponent;
    logic [SNAP_W-1:0]       n_snap;
    logic [MAT_BEAT_W-1:0]   beat;
  } sdw_rvt_hdr_t;

  // Upper-triangle entry index of (row, col)
  function automatic int unsigned entry_index(input int unsigned row, input int unsigned col);
    return N_ELEM * row - (row * (row - 1)) / 2 + (col - row);
  endfunction

  // Term t of output entry k, read from the upper triangle of R
  function automatic sdw_rvt_term_t term_of(input int unsigned k, input int unsigned t);
    int unsigned   row;
    int unsigned   rest;
    int unsigned   col;
    int unsigned   p;
    int unsigned   q;
    int unsigned   a;
    int unsigned   b;
    int unsigned   swap;
    logic          imag;
    logic          neg;
    sdw_rvt_term_t term;
    row  = 0;
    rest = k;
    while (rest >= N_ELEM - row) begin
      rest = rest - (N_ELEM - row);
      row  = row + 1;
    end
    col  = row + rest;

    // Pick the block formula
    p    = (row < N_HALF) ? row : row - N_HALF;
    q    = (col < N_HALF) ? col : col - N_HALF;
    imag = (row < N_HALF) && (col >= N_HALF);
    case (t)
      0: begin
        a   = p;
        b   = q;
        neg = imag;
      end
      1: begin
        a   = q;
        b   = N_ELEM - 1 - p;
        neg = (row >= N_HALF);
      end
      2: begin
        a   = p;
        b   = N_ELEM - 1 - q;
        neg = (row >= N_HALF);
      end
      default: begin
        a   = N_ELEM - 1 - p;
        b   = N_ELEM - 1 - q;
        neg = 1'b0;
      end
    endcase

    // Fold entries below the diagonal onto their conjugates
    if (a > b) begin
      swap = a;
      a    = b;
      b    = swap;
      neg  = neg ^ imag;
    end
    term.zero = imag && (a == b);
    term.imag = imag;
    term.neg  = neg;
    term.src  = ENTRY_W'(entry_index(a, b));
    return term;
  endfunction

  logic running_q;
  logic in_fire;
  logic [MAT_BEAT_W-1:0] in_cnt_q;
  logic full_q;
  sdw_rvt_hdr_t hdr_q;
  logic [MAT_BEAT_W-1:0] ptr_q;
  logic adv;

  logic signed [MANT_W-1:0] ent_re[N_UPPER];
  logic signed [MANT_W-1:0] ent_im[N_UPPER];

  logic e1_valid_s1;
  sdw_rvt_hdr_t e1_hdr_s1;
  logic signed [MANT_W-1:0] e1_op_s1[MAT_LANES][N_TERMS];
  logic [MAT_LANES-1:0][N_TERMS-1:0] e1_neg_s1;
  logic signed [MANT_W-1:0] cand_op[MAT_LANES][N_TERMS];
  logic [MAT_LANES-1:0][N_TERMS-1:0] cand_neg;

  logic e2_valid_s2;
  sdw_rvt_hdr_t e2_hdr_s2;
  logic [MAT_LANES-1:0][MANT_W-1:0] e2_val_s2;
  logic [MAT_LANES-1:0][MANT_W-1:0] lane_val;

  sdw_mat_beat_t out_beat;
  logic skid_ready;

  // Leave reset one cycle before accepting
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // Fill the entry buffer beat by beat
  assign rvt_cov_ready = running_q && !full_q;
  assign in_fire = cov_rvt_valid && rvt_cov_ready && !sched_all_abort;
  assign adv = skid_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_cnt_q <= '0;
      full_q   <= 1'b0;
      ptr_q    <= '0;
    end else if (sched_all_abort) begin
      in_cnt_q <= '0;
      full_q   <= 1'b0;
      ptr_q    <= '0;
    end else begin
      if (in_fire) begin
        in_cnt_q <= (in_cnt_q == LAST_BEAT) ? '0 : in_cnt_q + 1'b1;
      end
      if (in_fire && (in_cnt_q == LAST_BEAT)) begin
        full_q <= 1'b1;
      end else if (adv && full_q && (ptr_q == LAST_BEAT)) begin
        full_q <= 1'b0;
      end
      if (adv && full_q) begin
        ptr_q <= (ptr_q == LAST_BEAT) ? '0 : ptr_q + 1'b1;
      end
    end
  end

  // Capture the matrix header from the last input beat
  always_ff @(posedge clk) begin
    if (in_fire && (in_cnt_q == LAST_BEAT)) begin
      hdr_q.tag      <= cov_rvt_beat.tag;
      hdr_q.exponent <= cov_rvt_beat.exponent + 1'b1;
      hdr_q.n_snap   <= cov_rvt_beat.n_snap;
      hdr_q.beat     <= '0;
    end
  end

  for (genvar k = 0; k < N_UPPER; k++) begin : g_entry
    localparam int unsigned BEAT = k / MAT_LANES;
    localparam int unsigned LANE = k % MAT_LANES;
    logic signed [MANT_W-1:0] re_q;
    logic signed [MANT_W-1:0] im_q;

    // Store one complex entry
    always_ff @(posedge clk) begin
      if (in_fire && (in_cnt_q == MAT_BEAT_W'(BEAT))) begin
        re_q <= cov_rvt_beat.re[LANE];
        im_q <= cov_rvt_beat.im[LANE];
      end
    end

    assign ent_re[k] = re_q;
    assign ent_im[k] = im_q;
  end

  // Select the four terms of every lane for the current beat
  for (genvar lane = 0; lane < MAT_LANES; lane++) begin : g_lane
    for (genvar t = 0; t < N_TERMS; t++) begin : g_term
      logic signed [MANT_W-1:0] by_beat[MAT_BEATS];
      logic [MAT_BEATS-1:0] neg_by_beat;

      for (genvar beat = 0; beat < MAT_BEATS; beat++) begin : g_beat
        localparam sdw_rvt_term_t TERM = term_of(MAT_LANES * beat + lane, t);
        if (TERM.zero) begin : g_zero
          assign by_beat[beat] = '0;
        end else if (TERM.imag) begin : g_imag
          assign by_beat[beat] = ent_im[TERM.src];
        end else begin : g_real
          assign by_beat[beat] = ent_re[TERM.src];
        end
        assign neg_by_beat[beat] = TERM.neg;
      end

      assign cand_op[lane][t]  = by_beat[ptr_q];
      assign cand_neg[lane][t] = neg_by_beat[ptr_q];
    end
  end

  // Register operands and signs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e1_valid_s1 <= 1'b0;
      e2_valid_s2 <= 1'b0;
    end else if (sched_all_abort) begin
      e1_valid_s1 <= 1'b0;
      e2_valid_s2 <= 1'b0;
    end else if (adv) begin
      e1_valid_s1 <= full_q;
      e2_valid_s2 <= e1_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (adv && full_q) begin
      e1_op_s1       <= cand_op;
      e1_neg_s1      <= cand_neg;
      e1_hdr_s1      <= hdr_q;
      e1_hdr_s1.beat <= ptr_q;
    end
  end

  // Add the signed terms, then halve twice with rounding
  always_comb begin
    for (int l = 0; l < MAT_LANES; l++) begin
      logic signed [SUM_W-1:0] sum;
      sum = SUM_W'(2);
      for (int t = 0; t < N_TERMS; t++) begin
        if (e1_neg_s1[l][t]) begin
          sum = sum - SUM_W'(e1_op_s1[l][t]);
        end else begin
          sum = sum + SUM_W'(e1_op_s1[l][t]);
        end
      end
      lane_val[l] = MANT_W'(sum >>> 2);
    end
  end

  always_ff @(posedge clk) begin
    if (adv && e1_valid_s1) begin
      e2_val_s2 <= lane_val;
      e2_hdr_s2 <= e1_hdr_s1;
    end
  end

  // Hand beats to ctx through the skid buffer
  assign out_beat.tag      = e2_hdr_s2.tag;
  assign out_beat.beat     = e2_hdr_s2.beat;
  assign out_beat.last     = (e2_hdr_s2.beat == LAST_BEAT);
  assign out_beat.exponent = e2_hdr_s2.exponent;
  assign out_beat.n_snap   = e2_hdr_s2.n_snap;
  assign out_beat.val      = e2_val_s2;

  sdw_skid #(
      .T(sdw_mat_beat_t)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (sched_all_abort),
      .in_valid (e2_valid_s2),
      .in_ready (skid_ready),
      .in_data  (out_beat),
      .out_valid(rvt_ctx_valid),
      .out_ready(ctx_rvt_ready),
      .out_data (rvt_ctx_beat)
  );

endmodule
