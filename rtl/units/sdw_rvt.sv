// Unitary real transform

module sdw_rvt
  import sdw_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        sched_all_abort,
    input  sdw_job_desc_t [ N_JOBS-1:0] sched_all_desc,
    input  sdw_bank_tab_t [N_BANKS-1:0] cfg_all_tab,
    // Complex matrix from cov
    input  logic                        cov_rvt_valid,
    output logic                        rvt_cov_ready,
    input  sdw_cov_beat_t               cov_rvt_beat,
    // Real matrix to ctx
    output logic                        rvt_ctx_valid,
    input  logic                        ctx_rvt_ready,
    output sdw_mat_beat_t               rvt_ctx_beat
);

  localparam int unsigned N_TERMS = 4;
  localparam int unsigned ENTRY_W = $clog2(N_UPPER);
  localparam int unsigned PART_W = MANT_W + 3;
  localparam int unsigned SUM_W = MANT_W + 5;
  localparam logic [MAT_BEAT_W-1:0] LAST_BEAT = MAT_BEAT_W'(MAT_BEATS - 1);

  // Smoothing pass 1 forms the 81 real and imaginary parts of U, eight a step
  localparam int unsigned SUB_SIDE = 3;
  localparam int unsigned PART_STEPS = 11;
  localparam int unsigned N_PARTS = PART_STEPS * MAT_LANES;
  localparam int unsigned PART_IDX_W = $clog2(N_PARTS);
  localparam int unsigned N_CENTRE = 2 * SUB_HALF;
  localparam int unsigned CENTRE_LANES = 2;
  localparam int unsigned CENTRE_GROUPS = N_CENTRE / CENTRE_LANES;
  localparam int unsigned GROUP_W = $clog2(CENTRE_GROUPS);
  localparam int unsigned CENTRE_W = $clog2(N_CENTRE);

  // Step schedule of one matrix
  localparam int unsigned STEP_W = 5;
  localparam int unsigned N_SCHED = 2 ** (STEP_W + 1);
  localparam logic [STEP_W-1:0] NORMAL_LAST = STEP_W'(MAT_BEATS - 1);
  localparam logic [STEP_W-1:0] SMOOTH_LAST_READ = STEP_W'(PART_STEPS - 1);
  localparam int unsigned SMOOTH_OUT_FIRST = PART_STEPS + 1;
  localparam logic [STEP_W-1:0] SMOOTH_LAST = STEP_W'(SMOOTH_OUT_FIRST + MAT_BEATS - 1);
  localparam int unsigned CENTRE_SUM_FIRST = 3;
  localparam int unsigned CENTRE_REDUCE_FIRST = CENTRE_SUM_FIRST + 1;
  localparam int unsigned CENTRE_WRITE_FIRST = CENTRE_SUM_FIRST + 2;

  // Operand source of one term
  typedef enum logic [2:0] {
    SRC_ZERO,
    SRC_ENTRY_RE,
    SRC_ENTRY_IM,
    SRC_PART,
    SRC_CENTRE
  } sdw_rvt_src_e;

  // One signed term of an unscaled output sum
  typedef struct packed {
    sdw_rvt_src_e       kind;
    logic               neg;
    logic [ENTRY_W-1:0] src;
  } sdw_rvt_term_t;

  // Real or imaginary part of U(a, b), a <= b
  typedef struct packed {
    logic       used;
    logic       imag;
    logic [3:0] a;
    logic [3:0] b;
  } sdw_rvt_part_t;

  typedef sdw_rvt_part_t [N_PARTS-1:0] sdw_rvt_part_list_t;
  typedef logic [1:0][SUB_N-1:0][SUB_N-1:0][PART_IDX_W-1:0] sdw_rvt_part_map_t;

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

  // Row of upper-triangle entry k
  function automatic int unsigned row_of(input int unsigned k);
    int unsigned row;
    int unsigned rest;
    row  = 0;
    rest = k;
    while (rest >= N_ELEM - row) begin
      rest = rest - (N_ELEM - row);
      row  = row + 1;
    end
    return row;
  endfunction

  // Array element of subarray element m in subarray k
  function automatic int unsigned sub_element(input int unsigned k, input int unsigned m);
    return 4 * (m / SUB_SIDE + k / 2) + (m % SUB_SIDE + k % 2);
  endfunction

  // A term of R(a, b) folded onto the upper triangle
  function automatic sdw_rvt_term_t entry_term(input logic imag, input logic neg_in,
                                               input int unsigned a_in, input int unsigned b_in);
    int unsigned   a;
    int unsigned   b;
    logic          neg;
    sdw_rvt_term_t term;
    a = (a_in > b_in) ? b_in : a_in;
    b = (a_in > b_in) ? a_in : b_in;
    neg = neg_in ^ (imag && (a_in > b_in));
    term.kind = (imag && (a == b)) ? SRC_ZERO : (imag ? SRC_ENTRY_IM : SRC_ENTRY_RE);
    term.neg = neg;
    term.src = ENTRY_W'(entry_index(a, b));
    return term;
  endfunction

  // Term t of output entry k in the normal mode
  function automatic sdw_rvt_term_t normal_term(input int unsigned k, input int unsigned t);
    int unsigned row;
    int unsigned col;
    int unsigned p;
    int unsigned q;
    int unsigned a;
    int unsigned b;
    logic        imag;
    logic        neg;
    row  = row_of(k);
    col  = row + k - entry_index(row, row);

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
    return entry_term(imag, neg, a, b);
  endfunction

  // Parts of U in pass 1 order, those of the centre row and column first
  function automatic sdw_rvt_part_list_t part_list();
    sdw_rvt_part_list_t list;
    int unsigned        n;
    list = '0;
    n    = 0;
    for (int imag = 0; imag < 2; imag++) begin
      for (int p = 0; p < SUB_HALF; p++) begin
        list[n] = '{used: 1'b1, imag: imag[0], a: 4'(p), b: 4'(SUB_CENTRE)};
        n++;
      end
    end
    for (int imag = 0; imag < 2; imag++) begin
      for (int c = SUB_CENTRE + 1; c < SUB_N; c++) begin
        list[n] = '{used: 1'b1, imag: imag[0], a: 4'(SUB_CENTRE), b: 4'(c)};
        n++;
      end
    end
    for (int a = 0; a < SUB_N; a++) begin
      for (int b = a; b < SUB_N; b++) begin
        if (!((a < SUB_CENTRE && b == SUB_CENTRE) || (a == SUB_CENTRE && b > SUB_CENTRE))) begin
          list[n] = '{used: 1'b1, imag: 1'b0, a: 4'(a), b: 4'(b)};
          n++;
          if (a != b) begin
            list[n] = '{used: 1'b1, imag: 1'b1, a: 4'(a), b: 4'(b)};
            n++;
          end
        end
      end
    end
    return list;
  endfunction

  // Pass 1 position of every part
  function automatic sdw_rvt_part_map_t part_map(input sdw_rvt_part_list_t list);
    sdw_rvt_part_map_t map;
    map = '0;
    for (int i = 0; i < N_PARTS; i++) begin
      if (list[i].used) begin
        map[list[i].imag][list[i].a][list[i].b] = PART_IDX_W'(i);
      end
    end
    return map;
  endfunction

  localparam sdw_rvt_part_list_t PARTS = part_list();
  localparam sdw_rvt_part_map_t PART_MAP = part_map(PARTS);

  // Term t of pass 1 part i, one subarray a term
  function automatic sdw_rvt_term_t part_term(input int unsigned i, input int unsigned t);
    sdw_rvt_term_t term;
    if (!PARTS[i].used) begin
      term = '0;
    end else begin
      term = entry_term(PARTS[i].imag, 1'b0, sub_element(t, int'(PARTS[i].a)),
                        sub_element(t, int'(PARTS[i].b)));
    end
    return term;
  endfunction

  // A signed part of U(a, b) for any a and b
  function automatic sdw_rvt_term_t sum_term(input logic imag, input logic neg_in,
                                             input int unsigned a_in, input int unsigned b_in);
    int unsigned   a;
    int unsigned   b;
    sdw_rvt_term_t term;
    a = (a_in > b_in) ? b_in : a_in;
    b = (a_in > b_in) ? a_in : b_in;
    term.kind = (imag && (a == b)) ? SRC_ZERO : SRC_PART;
    term.neg = neg_in ^ (imag && (a_in > b_in));
    term.src = ENTRY_W'(PART_MAP[imag][a][b]);
    return term;
  endfunction

  // Term t of output entry k in smoothing pass 2
  function automatic sdw_rvt_term_t smooth_term(input int unsigned k, input int unsigned t);
    int unsigned   row;
    int unsigned   col;
    int unsigned   p;
    int unsigned   q;
    int unsigned   a;
    int unsigned   b;
    int unsigned   last;
    logic          imag;
    logic          neg;
    sdw_rvt_term_t term;
    row  = row_of(k);
    col  = row + k - entry_index(row, row);
    last = SUB_N - 1;
    term = '0;
    if (col < SUB_N) begin
      if ((row == SUB_CENTRE) && (col == SUB_CENTRE)) begin
        if (t < 2) term = sum_term(1'b0, 1'b0, SUB_CENTRE, SUB_CENTRE);
      end else if (col == SUB_CENTRE) begin
        if (t == 0) term = '{kind: SRC_CENTRE, neg: 1'b0, src: ENTRY_W'(row)};
      end else if (row == SUB_CENTRE) begin
        if (t == 0) term = '{kind: SRC_CENTRE, neg: 1'b0, src: ENTRY_W'(col - 1)};
      end else begin
        p    = (row < SUB_CENTRE) ? row : row - SUB_CENTRE - 1;
        q    = (col < SUB_CENTRE) ? col : col - SUB_CENTRE - 1;
        imag = (row < SUB_CENTRE) && (col > SUB_CENTRE);
        case (t)
          0: begin
            a   = p;
            b   = q;
            neg = imag;
          end
          1: begin
            a   = p;
            b   = last - q;
            neg = !imag && (row > SUB_CENTRE);
          end
          2: begin
            a   = last - p;
            b   = q;
            neg = imag || (row > SUB_CENTRE);
          end
          default: begin
            a   = last - p;
            b   = last - q;
            neg = 1'b0;
          end
        endcase
        term = sum_term(imag, neg, a, b);
      end
    end
    return term;
  endfunction

  // Term t of lane l at schedule point {smooth, step}
  function automatic sdw_rvt_term_t sched_term(input int unsigned index, input int unsigned lane,
                                               input int unsigned t);
    int unsigned   step;
    sdw_rvt_term_t term;
    step = index % (2 ** STEP_W);
    term = '0;
    if (index < 2 ** STEP_W) begin
      if (step < MAT_BEATS) term = normal_term(MAT_LANES * step + lane, t);
    end else if (step < PART_STEPS) begin
      term = part_term(MAT_LANES * step + lane, t);
    end else if ((step >= SMOOTH_OUT_FIRST) && (step < SMOOTH_OUT_FIRST + MAT_BEATS)) begin
      term = smooth_term(MAT_LANES * (step - SMOOTH_OUT_FIRST) + lane, t);
    end
    return term;
  endfunction

  // The two parts of U summed for centre entry i
  function automatic int unsigned centre_part(input int unsigned i, input int unsigned which);
    int unsigned q;
    int unsigned part;
    if (i < SUB_HALF) begin
      part = (which == 0) ? int'(PART_MAP[0][i][SUB_CENTRE]) : int'(PART_MAP[0][SUB_CENTRE][SUB_N-1-i]);
    end else begin
      q = i - SUB_HALF;
      part = (which == 0) ? int'(PART_MAP[1][SUB_CENTRE][SUB_N-1-q]) : int'(PART_MAP[1][q][SUB_CENTRE]);
    end
    return part;
  endfunction

  logic running_q;
  logic in_fire;
  logic [MAT_BEAT_W-1:0] in_cnt_q;
  logic full_q;
  sdw_rvt_hdr_t hdr_q;
  logic adv;

  logic active_q;
  logic [STEP_W-1:0] step_q;
  logic smooth_q;
  sdw_rvt_hdr_t run_hdr_q;
  logic cur_run;
  logic cur_start;
  logic [STEP_W-1:0] cur_step;
  logic cur_smooth;
  logic bank_smooth;
  sdw_rvt_hdr_t cur_hdr;
  logic [STEP_W-1:0] cur_last;
  logic [STEP_W-1:0] cur_last_read;
  logic cur_issue;
  logic cur_part;
  logic [STEP_W:0] sched_index;

  logic signed [MANT_W-1:0] ent_re[N_UPPER];
  logic signed [MANT_W-1:0] ent_im[N_UPPER];
  logic signed [PART_W-1:0] part_val[N_PARTS];
  logic signed [MANT_W-1:0] centre_val[N_CENTRE];

  logic e1_valid_s1;
  logic e1_part_s1;
  logic e1_smooth_s1;
  logic [STEP_W-1:0] e1_step_s1;
  sdw_rvt_hdr_t e1_hdr_s1;
  logic signed [PART_W-1:0] e1_op_s1[MAT_LANES][N_TERMS];
  logic [MAT_LANES-1:0][N_TERMS-1:0] e1_neg_s1;
  logic [MAT_LANES-1:0] e1_direct_s1;
  logic signed [PART_W-1:0] cand_op[MAT_LANES][N_TERMS];
  logic [MAT_LANES-1:0][N_TERMS-1:0] cand_neg;
  logic [MAT_LANES-1:0] cand_direct;
  logic signed [SUM_W-1:0] lane_sum[MAT_LANES];
  logic part_write;

  logic e2_valid_s2;
  sdw_rvt_hdr_t e2_hdr_s2;
  logic [MAT_LANES-1:0][MANT_W-1:0] e2_val_s2;
  logic [MAT_LANES-1:0][MANT_W-1:0] lane_val;

  logic centre_sum_en;
  logic centre_reduce_en;
  logic centre_write;
  logic [GROUP_W-1:0] centre_sum_group;
  logic [GROUP_W-1:0] centre_write_group;
  logic signed [MANT_W-1:0] centre_new[CENTRE_LANES];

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

  // Choose the matrix and step of the add network
  assign bank_smooth = cfg_all_tab[sched_all_desc[hdr_q.tag.slot].bank].smooth;
  assign cur_start = !active_q && full_q;
  assign cur_run = active_q || full_q;
  assign cur_step = active_q ? step_q : '0;
  assign cur_smooth = active_q ? smooth_q : bank_smooth;
  assign cur_hdr = active_q ? run_hdr_q : hdr_q;
  assign cur_last = cur_smooth ? SMOOTH_LAST : NORMAL_LAST;
  assign cur_last_read = cur_smooth ? SMOOTH_LAST_READ : NORMAL_LAST;
  assign cur_part = cur_smooth && (cur_step <= SMOOTH_LAST_READ);
  assign cur_issue = cur_run &&
      (!cur_smooth || cur_part || (cur_step >= STEP_W'(SMOOTH_OUT_FIRST)));
  assign sched_index = {cur_smooth, cur_step};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_cnt_q <= '0;
      full_q   <= 1'b0;
      active_q <= 1'b0;
      step_q   <= '0;
      smooth_q <= 1'b0;
    end else if (sched_all_abort) begin
      in_cnt_q <= '0;
      full_q   <= 1'b0;
      active_q <= 1'b0;
      step_q   <= '0;
      smooth_q <= 1'b0;
    end else begin
      if (in_fire) begin
        in_cnt_q <= (in_cnt_q == LAST_BEAT) ? '0 : in_cnt_q + 1'b1;
      end
      if (in_fire && (in_cnt_q == LAST_BEAT)) begin
        full_q <= 1'b1;
      end else if (adv && cur_run && (cur_step == cur_last_read)) begin
        full_q <= 1'b0;
      end
      if (adv && cur_run) begin
        active_q <= (cur_step != cur_last);
        step_q   <= (cur_step == cur_last) ? '0 : cur_step + 1'b1;
        smooth_q <= cur_smooth;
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

  // Keep the header of the running matrix, since the next one may arrive during pass 2
  always_ff @(posedge clk) begin
    if (adv && cur_start) begin
      run_hdr_q <= hdr_q;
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

  // Select the four terms of every lane for the current step
  for (genvar lane = 0; lane < MAT_LANES; lane++) begin : g_lane
    for (genvar t = 0; t < N_TERMS; t++) begin : g_term
      logic signed [PART_W-1:0] by_sched[N_SCHED];
      logic [N_SCHED-1:0] neg_by_sched;

      for (genvar index = 0; index < N_SCHED; index++) begin : g_sched
        localparam sdw_rvt_term_t TERM = sched_term(index, lane, t);
        if (TERM.kind == SRC_ENTRY_RE) begin : g_re
          assign by_sched[index] = PART_W'(ent_re[TERM.src]);
        end else if (TERM.kind == SRC_ENTRY_IM) begin : g_im
          assign by_sched[index] = PART_W'(ent_im[TERM.src]);
        end else if (TERM.kind == SRC_PART) begin : g_part
          assign by_sched[index] = part_val[PART_IDX_W'(TERM.src)];
        end else if (TERM.kind == SRC_CENTRE) begin : g_centre
          assign by_sched[index] = PART_W'(centre_val[CENTRE_W'(TERM.src)]);
        end else begin : g_zero
          assign by_sched[index] = '0;
        end
        assign neg_by_sched[index] = TERM.neg;
      end

      assign cand_op[lane][t]  = by_sched[sched_index];
      assign cand_neg[lane][t] = neg_by_sched[sched_index];
    end

    // Mark the lanes that pass a scaled centre entry through
    logic [N_SCHED-1:0] direct_by_sched;

    for (genvar index = 0; index < N_SCHED; index++) begin : g_direct
      localparam sdw_rvt_term_t TERM = sched_term(index, lane, 0);
      assign direct_by_sched[index] = (TERM.kind == SRC_CENTRE);
    end

    assign cand_direct[lane] = direct_by_sched[sched_index];
  end

  // Register operands, signs and the step
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e1_valid_s1 <= 1'b0;
      e2_valid_s2 <= 1'b0;
    end else if (sched_all_abort) begin
      e1_valid_s1 <= 1'b0;
      e2_valid_s2 <= 1'b0;
    end else if (adv) begin
      e1_valid_s1 <= cur_issue;
      e2_valid_s2 <= e1_valid_s1 && !e1_part_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (adv && cur_issue) begin
      e1_op_s1 <= cand_op;
      e1_neg_s1 <= cand_neg;
      e1_direct_s1 <= cand_direct;
      e1_part_s1 <= cur_part;
      e1_smooth_s1 <= cur_smooth;
      e1_step_s1 <= cur_step;
      e1_hdr_s1 <= cur_hdr;
      e1_hdr_s1.beat <= cur_smooth ? MAT_BEAT_W'(cur_step - STEP_W'(SMOOTH_OUT_FIRST)) :
          MAT_BEAT_W'(cur_step);
    end
  end

  // Add the signed terms with the rounding constant of the pass
  always_comb begin
    for (int l = 0; l < MAT_LANES; l++) begin
      logic signed [SUM_W-1:0] sum;
      if (e1_part_s1) begin
        sum = '0;
      end else if (e1_smooth_s1) begin
        sum = SUM_W'(8);
      end else begin
        sum = SUM_W'(2);
      end
      for (int t = 0; t < N_TERMS; t++) begin
        if (e1_neg_s1[l][t]) begin
          sum = sum - SUM_W'(e1_op_s1[l][t]);
        end else begin
          sum = sum + SUM_W'(e1_op_s1[l][t]);
        end
      end
      lane_sum[l] = sum;
    end
  end

  // Scale the sums to output mantissas
  always_comb begin
    for (int l = 0; l < MAT_LANES; l++) begin
      if (e1_direct_s1[l]) begin
        lane_val[l] = MANT_W'(e1_op_s1[l][0]);
      end else if (e1_smooth_s1) begin
        lane_val[l] = MANT_W'(lane_sum[l] >>> 4);
      end else begin
        lane_val[l] = MANT_W'(lane_sum[l] >>> 2);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (adv && e1_valid_s1 && !e1_part_s1) begin
      e2_val_s2 <= lane_val;
      e2_hdr_s2 <= e1_hdr_s1;
    end
  end

  // Write pass 1 sums into the part buffer
  assign part_write = adv && e1_valid_s1 && e1_part_s1;

  for (genvar i = 0; i < N_PARTS; i++) begin : g_part
    localparam int unsigned STEP = i / MAT_LANES;
    localparam int unsigned LANE = i % MAT_LANES;
    if (PARTS[i].used) begin : g_used
      logic signed [PART_W-1:0] value_q;

      always_ff @(posedge clk) begin
        if (part_write && (e1_step_s1 == STEP_W'(STEP))) begin
          value_q <= PART_W'(lane_sum[LANE]);
        end
      end

      assign part_val[i] = value_q;
    end else begin : g_unused
      assign part_val[i] = '0;
    end
  end

  // Scale the centre row and column by sqrt 2, two entries a step
  assign centre_sum_en = adv && active_q && smooth_q &&
      (step_q >= STEP_W'(CENTRE_SUM_FIRST)) &&
      (step_q < STEP_W'(CENTRE_SUM_FIRST + CENTRE_GROUPS));
  assign centre_reduce_en = adv && active_q && smooth_q &&
      (step_q >= STEP_W'(CENTRE_REDUCE_FIRST)) &&
      (step_q < STEP_W'(CENTRE_REDUCE_FIRST + CENTRE_GROUPS));
  assign centre_write = adv && active_q && smooth_q &&
      (step_q >= STEP_W'(CENTRE_WRITE_FIRST)) &&
      (step_q < STEP_W'(CENTRE_WRITE_FIRST + CENTRE_GROUPS));
  assign centre_sum_group = GROUP_W'(step_q - STEP_W'(CENTRE_SUM_FIRST));
  assign centre_write_group = GROUP_W'(step_q - STEP_W'(CENTRE_WRITE_FIRST));

  for (genvar j = 0; j < CENTRE_LANES; j++) begin : g_root2
    logic signed [PART_W-1:0] by_group_a[CENTRE_GROUPS];
    logic signed [PART_W-1:0] by_group_b[CENTRE_GROUPS];

    for (genvar g = 0; g < CENTRE_GROUPS; g++) begin : g_group
      assign by_group_a[g] = part_val[centre_part(CENTRE_LANES*g+j, 0)];
      assign by_group_b[g] = part_val[centre_part(CENTRE_LANES*g+j, 1)];
    end

    sdw_rvt_root2 #(
        .IN_W(PART_W)
    ) u_root2 (
        .clk      (clk),
        .sum_en   (centre_sum_en),
        .part_a   (by_group_a[centre_sum_group]),
        .part_b   (by_group_b[centre_sum_group]),
        .reduce_en(centre_reduce_en),
        .value    (centre_new[j])
    );
  end

  for (genvar i = 0; i < N_CENTRE; i++) begin : g_centre
    logic signed [MANT_W-1:0] value_q;

    always_ff @(posedge clk) begin
      if (centre_write && (centre_write_group == GROUP_W'(i / CENTRE_LANES))) begin
        value_q <= centre_new[i%CENTRE_LANES];
      end
    end

    assign centre_val[i] = value_q;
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
