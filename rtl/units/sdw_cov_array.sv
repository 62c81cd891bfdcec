// Covariance CMAC array

module sdw_cov_array
  import sdw_pkg::*;
#(
    parameter  int unsigned READ_LANES = MAT_LANES,
    localparam int unsigned READ_STEPS = N_UPPER / READ_LANES,
    localparam int unsigned STEP_W     = $clog2(READ_STEPS),
    localparam int unsigned N_BUF      = 2 * N_POL,
    localparam int unsigned BUF_W      = $clog2(N_BUF)
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        clr,
    // Snapshot buffer write
    input  logic                        snap_wr_en,
    input  logic        [    BUF_W-1:0] snap_wr_sel,
    input  logic        [   ELEM_W-1:0] snap_wr_elem,
    input  logic signed [     IQ_W-1:0] snap_wr_i,
    input  logic signed [     IQ_W-1:0] snap_wr_q,
    // Row issue
    input  logic                        issue_valid,
    input  logic        [    BUF_W-1:0] issue_sel,
    input  logic        [   ELEM_W-1:0] issue_row,
    input  logic                        issue_first,
    output logic                        busy,
    // Normalization read
    output logic        [COV_ACC_W-1:0] diag_or,
    input  logic        [   STEP_W-1:0] rd_step,
    output logic signed [COV_ACC_W-1:0] rd_re       [READ_LANES],
    output logic signed [COV_ACC_W-1:0] rd_im       [READ_LANES]
);

  localparam int unsigned PROD_W = 2 * IQ_W;

  // Upper-triangle entry index of (row, col)
  function automatic int unsigned entry_index(input int unsigned row, input int unsigned col);
    return N_ELEM * row - (row * (row - 1)) / 2 + (col - row);
  endfunction

  logic signed [IQ_W-1:0] snap_i_q[N_BUF][N_ELEM];
  logic signed [IQ_W-1:0] snap_q_q[N_BUF][N_ELEM];

  logic op_valid_s1;
  logic op_first_s1;
  logic [BUF_W-1:0] op_sel_s1;
  logic [ELEM_W-1:0] op_row_s1;
  logic signed [IQ_W-1:0] op_i_s1;
  logic signed [IQ_W-1:0] op_q_s1;

  logic prod_valid_s2;
  logic signed [PROD_W-1:0] prod_ii_s2[N_ELEM];
  logic signed [PROD_W-1:0] prod_qq_s2[N_ELEM];
  logic signed [PROD_W-1:0] prod_qi_s2[N_ELEM];
  logic signed [PROD_W-1:0] prod_iq_s2[N_ELEM];

  logic signed [COV_ACC_W-1:0] acc_re[N_UPPER];
  logic signed [COV_ACC_W-1:0] acc_im[N_UPPER];
  logic signed [COV_ACC_W-1:0] col_re[N_ELEM][N_ELEM];
  logic signed [COV_ACC_W-1:0] col_im[N_ELEM][N_ELEM];
  logic signed [COV_ACC_W-1:0] sum_re[N_ELEM];
  logic signed [COV_ACC_W-1:0] sum_im[N_ELEM];

  assign busy = op_valid_s1 || prod_valid_s2;

  // Collect snapshot samples by element
  always_ff @(posedge clk) begin
    if (snap_wr_en) begin
      snap_i_q[snap_wr_sel][snap_wr_elem] <= snap_wr_i;
      snap_q_q[snap_wr_sel][snap_wr_elem] <= snap_wr_q;
    end
  end

  // Track rows in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_s1   <= 1'b0;
      prod_valid_s2 <= 1'b0;
    end else if (clr) begin
      op_valid_s1   <= 1'b0;
      prod_valid_s2 <= 1'b0;
    end else begin
      op_valid_s1   <= issue_valid;
      prod_valid_s2 <= op_valid_s1;
    end
  end

  // Register the row operand
  always_ff @(posedge clk) begin
    if (issue_valid) begin
      op_first_s1 <= issue_first;
      op_sel_s1   <= issue_sel;
      op_row_s1   <= issue_row;
      op_i_s1     <= snap_i_q[issue_sel][issue_row];
      op_q_s1     <= snap_q_q[issue_sel][issue_row];
    end
  end

  for (genvar col = 0; col < N_ELEM; col++) begin : g_col
    logic signed [IQ_W-1:0] col_i;
    logic signed [IQ_W-1:0] col_q;
    logic [col:0] write_hot_s2;
    logic [col:0] add_hot_s2;
    logic signed [COV_ACC_W-1:0] base_re;
    logic signed [COV_ACC_W-1:0] base_im;

    assign col_i = snap_i_q[op_sel_s1][col];
    assign col_q = snap_q_q[op_sel_s1][col];

    // Multiply row sample by column sample
    always_ff @(posedge clk) begin
      if (op_valid_s1 && (int'(op_row_s1) <= col)) begin
        prod_ii_s2[col] <= op_i_s1 * col_i;
        prod_qq_s2[col] <= op_q_s1 * col_q;
        prod_qi_s2[col] <= op_q_s1 * col_i;
        prod_iq_s2[col] <= op_i_s1 * col_q;
      end
    end

    // Decode the row per column, so each select drives one column only
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_hot_s2 <= '0;
        add_hot_s2   <= '0;
      end else if (clr) begin
        write_hot_s2 <= '0;
        add_hot_s2   <= '0;
      end else begin
        for (int r = 0; r <= col; r++) begin
          write_hot_s2[r] <= op_valid_s1 && (op_row_s1 == ELEM_W'(r));
          add_hot_s2[r]   <= op_valid_s1 && (op_row_s1 == ELEM_W'(r)) && !op_first_s1;
        end
      end
    end

    // Add into the selected row entry, or load it for a first snapshot
    always_comb begin
      base_re = '0;
      base_im = '0;
      for (int r = 0; r <= col; r++) begin
        base_re = base_re | ({COV_ACC_W{add_hot_s2[r]}} & col_re[col][r]);
        base_im = base_im | ({COV_ACC_W{add_hot_s2[r]}} & col_im[col][r]);
      end
    end

    assign sum_re[col] = base_re + COV_ACC_W'(prod_ii_s2[col]) + COV_ACC_W'(prod_qq_s2[col]);
    assign sum_im[col] = base_im + COV_ACC_W'(prod_qi_s2[col]) - COV_ACC_W'(prod_iq_s2[col]);

    for (genvar row = 0; row < N_ELEM; row++) begin : g_row
      if (row <= col) begin : g_entry
        localparam int unsigned K = entry_index(row, col);
        logic signed [COV_ACC_W-1:0] re_q;

        // Accumulate real part
        always_ff @(posedge clk) begin
          if (write_hot_s2[row]) begin
            re_q <= sum_re[col];
          end
        end

        assign acc_re[K]        = re_q;
        assign col_re[col][row] = re_q;

        if (row < col) begin : g_imag
          logic signed [COV_ACC_W-1:0] im_q;

          // Accumulate imaginary part
          always_ff @(posedge clk) begin
            if (write_hot_s2[row]) begin
              im_q <= sum_im[col];
            end
          end

          assign acc_im[K]        = im_q;
          assign col_im[col][row] = im_q;
        end else begin : g_real
          assign acc_im[K]        = '0;
          assign col_im[col][row] = '0;
        end
      end else begin : g_none
        assign col_re[col][row] = '0;
        assign col_im[col][row] = '0;
      end
    end
  end

  // Merge diagonal leading ones
  always_comb begin
    diag_or = '0;
    for (int e = 0; e < N_ELEM; e++) begin
      diag_or = diag_or | acc_re[entry_index(e, e)];
    end
  end

  // Select one step of entries per lane
  for (genvar lane = 0; lane < READ_LANES; lane++) begin : g_lane
    logic signed [COV_ACC_W-1:0] lane_re[READ_STEPS];
    logic signed [COV_ACC_W-1:0] lane_im[READ_STEPS];

    for (genvar step = 0; step < READ_STEPS; step++) begin : g_step
      assign lane_re[step] = acc_re[READ_LANES*step+lane];
      assign lane_im[step] = acc_im[READ_LANES*step+lane];
    end

    assign rd_re[lane] = lane_re[rd_step];
    assign rd_im[lane] = lane_im[rd_step];
  end

endmodule
