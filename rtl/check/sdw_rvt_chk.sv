// Real transform checker

module sdw_rvt_chk
  import sdw_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          sched_all_abort,
    input sdw_job_desc_t [   N_JOBS-1:0] sched_all_desc,
    input sdw_bank_tab_t [  N_BANKS-1:0] cfg_all_tab,
    input logic                          cov_rvt_valid,
    input logic                          rvt_cov_ready,
    input sdw_cov_beat_t                 cov_rvt_beat,
    input logic                          rvt_ctx_valid,
    input logic                          ctx_rvt_ready,
    input sdw_mat_beat_t                 rvt_ctx_beat,
    input logic                          part_write,
    input logic                          e1_valid_s1,
    input logic                          e1_part_s1,
    input logic                          e1_smooth_s1,
    input logic          [MAT_LANES-1:0] e1_direct_s1,
    input logic signed   [   MANT_W+4:0] lane_sum       [MAT_LANES]
);

  localparam int unsigned PEND_DEPTH = 4;
  localparam int unsigned PEND_W = $clog2(PEND_DEPTH);
  localparam int unsigned TRACE_W = MANT_W + 8;
  localparam logic signed [MANT_W-1:0] MANT_MAX = MANT_W'(1 << (MANT_LEAD_BIT + 1));
  localparam logic signed [MANT_W-1:0] MANT_MIN = -MANT_MAX;
  localparam logic signed [TRACE_W-1:0] TRACE_LOW = -TRACE_W'(8);
  localparam logic signed [TRACE_W-1:0] TRACE_HIGH = TRACE_W'(16);
  localparam logic signed [TRACE_W-1:0] SMOOTH_TRACE_LOW = -TRACE_W'(63);
  localparam logic signed [TRACE_W-1:0] SMOOTH_TRACE_HIGH = TRACE_W'(72);

  // Matrix seen at the input, waiting for its output
  typedef struct packed {
    sdw_job_tag_t              tag;
    logic signed [EXP_W-1:0]   exponent;
    logic [SNAP_W-1:0]         n_snap;
    logic signed [TRACE_W-1:0] trace;
    logic                      smooth;
    logic signed [TRACE_W-1:0] sub_trace;
  } sdw_rvt_pend_t;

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

  // Lanes outside the 9x9 smoothed matrix
  function automatic logic [MAT_BEATS-1:0][MAT_LANES-1:0] pad_mask();
    logic [MAT_BEATS-1:0][MAT_LANES-1:0] mask;
    int unsigned k;
    mask = '0;
    for (int unsigned row = 0; row < N_ELEM; row++) begin
      for (int unsigned col = row; col < N_ELEM; col++) begin
        k = N_ELEM * row - (row * (row - 1)) / 2 + (col - row);
        mask[k/MAT_LANES][k%MAT_LANES] = (col >= SUB_N);
      end
    end
    return mask;
  endfunction

  // Number of subarrays that hold each array element
  function automatic int unsigned sub_weight(input int unsigned e);
    int unsigned row;
    int unsigned col;
    row = e / 4;
    col = e % 4;
    return ((row == 0 || row == 3) ? 1 : 2) * ((col == 0 || col == 3) ? 1 : 2);
  endfunction

  localparam logic [MAT_BEATS-1:0][MAT_LANES-1:0] DIAG = diag_mask();
  localparam logic [MAT_BEATS-1:0][MAT_LANES-1:0] PAD = pad_mask();

  logic in_fire;
  logic out_fire;
  logic [MAT_BEAT_W-1:0] in_next_q;
  logic [MAT_BEAT_W-1:0] out_next_q;
  sdw_job_tag_t in_tag_q;
  logic [EXP_W-1:0] in_exp_q;
  logic [SNAP_W-1:0] in_n_snap_q;
  logic signed [TRACE_W-1:0] in_trace_q;
  logic signed [TRACE_W-1:0] out_trace_q;
  logic signed [TRACE_W-1:0] in_trace;
  logic signed [TRACE_W-1:0] out_trace;
  logic signed [TRACE_W-1:0] in_beat_diag;
  logic signed [TRACE_W-1:0] in_beat_sub;
  logic signed [TRACE_W-1:0] in_sub_trace_q;
  logic signed [TRACE_W-1:0] in_sub_trace;
  logic in_smooth;
  logic out_pad_zero;
  logic signed [TRACE_W-1:0] out_beat_diag;
  logic out_in_range;
  logic out_diag_ok;
  sdw_rvt_pend_t pend_q[PEND_DEPTH];
  logic [PEND_W-1:0] pend_wr_q;
  logic [PEND_W-1:0] pend_rd_q;
  logic [PEND_W:0] pend_count_q;
  sdw_rvt_pend_t pend_head;

  assign in_fire  = cov_rvt_valid && rvt_cov_ready && !sched_all_abort;
  assign out_fire = rvt_ctx_valid && ctx_rvt_ready && !sched_all_abort;

  // Check both streams
  sdw_stream_chk #(
      .W($bits(sdw_cov_beat_t))
  ) u_in_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .abort  (sched_all_abort),
      .valid  (cov_rvt_valid),
      .ready  (rvt_cov_ready),
      .payload(cov_rvt_beat)
  );

  sdw_stream_chk #(
      .W($bits(sdw_mat_beat_t))
  ) u_out_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .abort  (sched_all_abort),
      .valid  (rvt_ctx_valid),
      .ready  (ctx_rvt_ready),
      .payload(rvt_ctx_beat)
  );

  // Sum the diagonal of each beat on both sides
  always_comb begin
    in_beat_diag  = '0;
    in_beat_sub   = '0;
    out_beat_diag = '0;
    out_in_range  = 1'b1;
    out_diag_ok   = 1'b1;
    out_pad_zero  = 1'b1;
    for (int l = 0; l < MAT_LANES; l++) begin
      logic signed [MANT_W-1:0] value;
      value = rvt_ctx_beat.val[l];
      out_in_range = out_in_range && (value >= MANT_MIN) && (value <= MANT_MAX);
      if (DIAG[rvt_ctx_beat.beat][l]) begin
        out_beat_diag = out_beat_diag + TRACE_W'(value);
        out_diag_ok   = out_diag_ok && (value >= 0);
      end
      if (PAD[rvt_ctx_beat.beat][l]) begin
        out_pad_zero = out_pad_zero && (value == '0);
      end
      if (DIAG[cov_rvt_beat.beat][l]) begin
        in_beat_diag = in_beat_diag + TRACE_W'($signed(cov_rvt_beat.re[l]));
      end
    end

    // Weight each input diagonal by the subarrays that hold it
    for (int unsigned e = 0; e < N_ELEM; e++) begin
      int unsigned k;
      k = N_ELEM * e - (e * (e - 1)) / 2;
      if (cov_rvt_beat.beat == MAT_BEAT_W'(k / MAT_LANES)) begin
        in_beat_sub = in_beat_sub +
            TRACE_W'(sub_weight(e)) * TRACE_W'($signed(cov_rvt_beat.re[k%MAT_LANES]));
      end
    end
  end

  assign in_trace = ((cov_rvt_beat.beat == '0) ? '0 : in_trace_q) + in_beat_diag;
  assign out_trace = ((rvt_ctx_beat.beat == '0) ? '0 : out_trace_q) + out_beat_diag;
  assign in_sub_trace = ((cov_rvt_beat.beat == '0) ? '0 : in_sub_trace_q) + in_beat_sub;

  // The bank of a job is fixed for its life, so the mode can be read at the input
  assign in_smooth = cfg_all_tab[sched_all_desc[cov_rvt_beat.tag.slot].bank].smooth;

  // Follow beat numbers and headers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_next_q    <= '0;
      out_next_q   <= '0;
      pend_wr_q    <= '0;
      pend_rd_q    <= '0;
      pend_count_q <= '0;
    end else if (sched_all_abort) begin
      in_next_q    <= '0;
      out_next_q   <= '0;
      pend_wr_q    <= '0;
      pend_rd_q    <= '0;
      pend_count_q <= '0;
    end else begin
      if (in_fire) begin
        in_next_q <= cov_rvt_beat.last ? '0 : in_next_q + 1'b1;
      end
      if (out_fire) begin
        out_next_q <= rvt_ctx_beat.last ? '0 : out_next_q + 1'b1;
      end
      if (in_fire && cov_rvt_beat.last) begin
        pend_wr_q <= pend_wr_q + 1'b1;
      end
      if (out_fire && rvt_ctx_beat.last) begin
        pend_rd_q <= pend_rd_q + 1'b1;
      end
      pend_count_q <= pend_count_q + (PEND_W + 1)'(in_fire && cov_rvt_beat.last) -
          (PEND_W + 1)'(out_fire && rvt_ctx_beat.last);
    end
  end

  always_ff @(posedge clk) begin
    if (in_fire) begin
      in_trace_q     <= in_trace;
      in_sub_trace_q <= in_sub_trace;
      if (cov_rvt_beat.beat == '0) begin
        in_tag_q    <= cov_rvt_beat.tag;
        in_exp_q    <= cov_rvt_beat.exponent;
        in_n_snap_q <= cov_rvt_beat.n_snap;
      end
      if (cov_rvt_beat.last) begin
        pend_q[pend_wr_q].tag       <= cov_rvt_beat.tag;
        pend_q[pend_wr_q].exponent  <= cov_rvt_beat.exponent;
        pend_q[pend_wr_q].n_snap    <= cov_rvt_beat.n_snap;
        pend_q[pend_wr_q].trace     <= in_trace;
        pend_q[pend_wr_q].smooth    <= in_smooth;
        pend_q[pend_wr_q].sub_trace <= in_sub_trace;
      end
    end
    if (out_fire) begin
      out_trace_q <= out_trace;
    end
  end

  assign pend_head = pend_q[pend_rd_q];

  a_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_fire |-> (cov_rvt_beat.beat == in_next_q) &&
          (cov_rvt_beat.last == (cov_rvt_beat.beat == MAT_BEAT_W'(MAT_BEATS - 1))))
  else $error("input beats out of order");

  a_in_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_fire && (cov_rvt_beat.beat != '0) |-> (cov_rvt_beat.tag == in_tag_q) &&
          (cov_rvt_beat.exponent == in_exp_q) &&
          (cov_rvt_beat.n_snap == in_n_snap_q))
  else $error("input header changed within a matrix");

  a_out_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_fire |-> (rvt_ctx_beat.beat == out_next_q) &&
          (rvt_ctx_beat.last == (rvt_ctx_beat.beat == MAT_BEAT_W'(MAT_BEATS - 1))))
  else $error("output beats out of order");

  a_out_has_input :
  assert property (@(posedge clk) disable iff (!rst_n) out_fire |-> (pend_count_q != '0))
  else $error("output beat without an input matrix");

  a_out_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_fire |-> (rvt_ctx_beat.tag == pend_head.tag) &&
          (rvt_ctx_beat.exponent == pend_head.exponent + 1'b1) &&
          (rvt_ctx_beat.n_snap == pend_head.n_snap))
  else $error("output header does not follow the input matrix");

  a_out_range :
  assert property (@(posedge clk) disable iff (!rst_n) out_fire |-> out_in_range && out_diag_ok)
  else $error("output mantissa out of range or negative diagonal");

  a_trace :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_fire && rvt_ctx_beat.last && !pend_head.smooth |->
          ((2 * out_trace - pend_head.trace) >= TRACE_LOW) &&
          ((2 * out_trace - pend_head.trace) <= TRACE_HIGH))
  else $error("trace of T departs from the trace of R");

  a_smooth_pad :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_fire && pend_head.smooth |-> out_pad_zero)
  else $error("smoothed matrix has a non-zero entry past row or column 8");

  a_smooth_trace :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_fire && rvt_ctx_beat.last && pend_head.smooth |->
          ((16 * out_trace - 2 * pend_head.sub_trace) >= SMOOTH_TRACE_LOW) &&
          ((16 * out_trace - 2 * pend_head.sub_trace) <= SMOOTH_TRACE_HIGH))
  else $error("trace of the smoothed matrix departs from the subarray traces of R");

  // Pass 1 and pass 2 sums stay inside the smoothing ranges
  for (genvar l = 0; l < MAT_LANES; l++) begin : g_lane
    a_part_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        part_write |-> (lane_sum[l] >= -(MANT_W + 5)'(1 << 24)) &&
            (lane_sum[l] <= (MANT_W + 5)'(1 << 24)))
    else $error("subarray sum U out of range");

    a_smooth_sum_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        e1_valid_s1 && !e1_part_s1 && e1_smooth_s1 && !e1_direct_s1[l] |->
            (lane_sum[l] >= -(MANT_W + 5)'((1 << 26) - 8)) &&
            (lane_sum[l] <= (MANT_W + 5)'((1 << 26) + 8)))
    else $error("smoothed sum V out of range");
  end

  a_quiet_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n) sched_all_abort |=> !rvt_ctx_valid)
  else $error("output after abort");

  a_pend_bound :
  assert property (@(posedge clk) disable iff (!rst_n) pend_count_q <= (PEND_W + 1)'(PEND_DEPTH - 1))
  else $error("more matrices in flight than the unit can hold");

endmodule

bind sdw_rvt sdw_rvt_chk u_sdw_rvt_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .sched_all_abort(sched_all_abort),
    .sched_all_desc (sched_all_desc),
    .cfg_all_tab    (cfg_all_tab),
    .cov_rvt_valid  (cov_rvt_valid),
    .rvt_cov_ready  (rvt_cov_ready),
    .cov_rvt_beat   (cov_rvt_beat),
    .rvt_ctx_valid  (rvt_ctx_valid),
    .ctx_rvt_ready  (ctx_rvt_ready),
    .rvt_ctx_beat   (rvt_ctx_beat),
    .part_write     (part_write),
    .e1_valid_s1    (e1_valid_s1),
    .e1_part_s1     (e1_part_s1),
    .e1_smooth_s1   (e1_smooth_s1),
    .e1_direct_s1   (e1_direct_s1),
    .lane_sum       (lane_sum)
);
