// Brent-Luk Jacobi array

module sdw_jac_array
  import sdw_pkg::*;
#(
    parameter int unsigned N = JAC_N,
    parameter int unsigned SHIFT_W = 6,
    parameter int unsigned LOAD_BEAT_W = 5
) (
    input  logic                                        clk,
    input  logic                                        ctrl_dpe_iter,
    input  logic        [    SHIFT_W-1:0]               ctrl_dpe_shift,
    input  logic        [    SHIFT_W-1:0]               ctrl_dpe_shift_m1,
    input  logic                                        ctrl_ope_iter,
    input  logic        [    SHIFT_W-1:0]               ctrl_ope_shift,
    input  logic                                        ctrl_dpe_conv,
    input  logic                                        ctrl_dpe_init,
    input  logic                                        ctrl_all_xchg,
    input  logic                                        ctrl_all_sh,
    input  logic                                        ctrl_all_shv,
    input  logic                                        ctrl_all_unload,
    input  logic                                        load_all_en,
    input  logic        [LOAD_BEAT_W-1:0]               load_all_beat,
    input  logic        [  MAT_LANES-1:0][  MANT_W-1:0] load_all_lanes,
    output logic signed [   EIGVAL_W-1:0]               array_out_eigval,
    output logic        [          N-1:0][EIGVEC_W-1:0] array_out_vec
);

  localparam int unsigned M = N / 2;
  localparam int unsigned N_OPE = M * (M - 1) / 2;
  localparam int unsigned LGN = $clog2(N);
  localparam int unsigned GUARD_FRAC = 3;
  localparam int unsigned W_M = 28 + LGN;
  localparam int unsigned W_V = 25;
  localparam int unsigned F_V = 22;

  // Find the position that feeds position u in the exchange
  function automatic int src_pos(input int u);
    if (u == 0) return 0;
    if (u == 2) return 1;
    if (u % 2 == 0) return u - 2;
    if (u == int'(N) - 1) return int'(N) - 2;
    return u + 2;
  endfunction

  function automatic int ope_idx(input int r, input int c);
    return r * int'(M) - (r * (r + 1)) / 2 + (c - r - 1);
  endfunction

  // Index entry (i, j), i <= j, in the upper triangle
  function automatic int tri_idx(input int i, input int j);
    return int'(N) * i - (i * (i - 1)) / 2 + (j - i);
  endfunction

  function automatic int beat_of(input int i, input int j);
    return tri_idx(i, j) / int'(MAT_LANES);
  endfunction

  function automatic int lane_of(input int i, input int j);
    return tri_idx(i, j) % int'(MAT_LANES);
  endfunction

  // Mark the OPE entries whose exchange source is an OPE
  function automatic logic [3:0] ope_shift_mask(input int r, input int c);
    logic [3:0] mask;
    int su;
    int sv;
    for (int e = 0; e < 4; e++) begin
      su = src_pos(2 * r + e / 2);
      sv = src_pos(2 * c + e % 2);
      mask[e] = (su / 2) != (sv / 2);
    end
    return mask;
  endfunction

  // Scale the input lanes into the matrix format
  logic [MAT_LANES-1:0][W_M-1:0] load_val;
  always_comb begin
    for (int l = 0; l < int'(MAT_LANES); l++) begin
      load_val[l] = W_M'($signed(load_all_lanes[l])) <<< GUARD_FRAC;
    end
  end

  logic [M-1:0][W_M-1:0] dpe_a;
  logic [M-1:0][W_M-1:0] dpe_b;
  logic [M-1:0][W_M-1:0] dpe_d;
  logic [M-1:0] dpe_sign_neg;
  logic [N_OPE-1:0][3:0][W_M-1:0] ope_val;
  logic [M*M-1:0][3:0][W_V-1:0] vpe_val;

  // Build the diagonal elements
  for (genvar k = 0; k < M; k++) begin : g_dpe
    localparam int SRC_A = src_pos(2 * k);
    localparam int SRC_D = src_pos(2 * k + 1);
    localparam int SRC_LO = SRC_A < SRC_D ? SRC_A : SRC_D;
    localparam int SRC_HI = SRC_A < SRC_D ? SRC_D : SRC_A;

    logic [W_M-1:0] xchg_a;
    logic [W_M-1:0] xchg_b;
    logic [W_M-1:0] xchg_d;
    logic [W_M-1:0] next_a;

    assign xchg_a = (SRC_A % 2 == 0) ? dpe_a[SRC_A/2] : dpe_d[SRC_A/2];
    assign xchg_d = (SRC_D % 2 == 0) ? dpe_a[SRC_D/2] : dpe_d[SRC_D/2];
    if (SRC_LO / 2 == SRC_HI / 2) begin : g_bad_src
      $error("DPE exchange source of b is a diagonal block");
    end else begin : g_b_src
      assign xchg_b = ope_val[ope_idx(SRC_LO/2, SRC_HI/2)][(SRC_LO%2)*2+(SRC_HI%2)];
    end
    if (k == M - 1) begin : g_last
      assign next_a = '0;
    end else begin : g_next
      assign next_a = dpe_a[k+1];
    end

    sdw_jac_dpe #(
        .W      (W_M),
        .SHIFT_W(SHIFT_W)
    ) u_dpe (
        .clk(clk),
        .ctrl_dpe_iter(ctrl_dpe_iter),
        .ctrl_dpe_shift(ctrl_dpe_shift),
        .ctrl_dpe_shift_m1(ctrl_dpe_shift_m1),
        .ctrl_dpe_conv(ctrl_dpe_conv),
        .ctrl_all_xchg(ctrl_all_xchg),
        .ctrl_dpe_init(ctrl_dpe_init),
        .ctrl_all_sh(ctrl_all_sh),
        .ctrl_all_unload(ctrl_all_unload),
        .load_dpe_a_en(load_all_en && load_all_beat == LOAD_BEAT_W'(beat_of(2 * k, 2 * k))),
        .load_dpe_b_en(load_all_en && load_all_beat == LOAD_BEAT_W'(beat_of(2 * k, 2 * k + 1))),
        .load_dpe_d_en(load_all_en && load_all_beat == LOAD_BEAT_W'(beat_of(2 * k + 1, 2 * k + 1))),
        .load_dpe_a(load_val[lane_of(2*k, 2*k)]),
        .load_dpe_b(load_val[lane_of(2*k, 2*k+1)]),
        .load_dpe_d(load_val[lane_of(2*k+1, 2*k+1)]),
        .xchg_dpe_a(xchg_a),
        .xchg_dpe_b(xchg_b),
        .xchg_dpe_d(xchg_d),
        .next_dpe_a(next_a),
        .dpe_all_sign_neg_q(dpe_sign_neg[k]),
        .dpe_all_a_q(dpe_a[k]),
        .dpe_all_b_q(dpe_b[k]),
        .dpe_all_d_q(dpe_d[k])
    );
  end

  // Build the off-diagonal elements
  for (genvar r = 0; r < M; r++) begin : g_ope_row
    for (genvar c = r + 1; c < M; c++) begin : g_ope_col
      logic [3:0][W_M-1:0] xchg_val;
      logic [3:0][W_M-1:0] entry_val;
      logic [3:0] entry_en;

      for (genvar e = 0; e < 4; e++) begin : g_entry
        localparam int ROW = 2 * r + e / 2;
        localparam int COL = 2 * c + e % 2;
        localparam int SU = src_pos(ROW);
        localparam int SV = src_pos(COL);
        localparam int LO = SU < SV ? SU : SV;
        localparam int HI = SU < SV ? SV : SU;

        if (LO / 2 == HI / 2) begin : g_from_dpe
          assign xchg_val[e] = dpe_b[LO/2];
        end else begin : g_from_ope
          assign xchg_val[e] = ope_val[ope_idx(LO/2, HI/2)][(LO%2)*2+(HI%2)];
        end
        assign entry_en[e]  = load_all_en && load_all_beat == LOAD_BEAT_W'(beat_of(ROW, COL));
        assign entry_val[e] = load_val[lane_of(ROW, COL)];
      end

      sdw_jac_ope #(
          .W         (W_M),
          .SHIFT_W   (SHIFT_W),
          .XCHG_SHIFT(ope_shift_mask(r, c))
      ) u_ope (
          .clk             (clk),
          .ctrl_ope_iter   (ctrl_ope_iter),
          .ctrl_ope_shift  (ctrl_ope_shift),
          .ctrl_all_xchg   (ctrl_all_xchg),
          .ctrl_all_sh     (ctrl_all_sh),
          .row_ope_sign_neg(dpe_sign_neg[r]),
          .col_ope_sign_neg(dpe_sign_neg[c]),
          .load_ope_en     (entry_en),
          .load_ope_val    (entry_val),
          .xchg_ope_val    (xchg_val),
          .ope_all_val_q   (ope_val[ope_idx(r, c)])
      );
    end
  end

  // Build the vector elements
  for (genvar r = 0; r < M; r++) begin : g_vpe_row
    for (genvar c = 0; c < M; c++) begin : g_vpe_col
      logic [3:0][W_V-1:0] xchg_val;
      logic [1:0][W_V-1:0] next_val;

      for (genvar e = 0; e < 4; e++) begin : g_entry
        localparam int SV = src_pos(2 * c + e % 2);
        assign xchg_val[e] = vpe_val[r*M+SV/2][(e/2)*2+(SV%2)];
      end
      if (c == M - 1) begin : g_last
        assign next_val = '0;
      end else begin : g_next
        assign next_val = {vpe_val[r*M+c+1][2], vpe_val[r*M+c+1][0]};
      end

      sdw_jac_vpe #(
          .W      (W_V),
          .FRAC   (F_V),
          .SHIFT_W(SHIFT_W),
          .DIAG   (r == c)
      ) u_vpe (
          .clk             (clk),
          .ctrl_ope_iter   (ctrl_ope_iter),
          .ctrl_ope_shift  (ctrl_ope_shift),
          .ctrl_all_xchg   (ctrl_all_xchg),
          .ctrl_all_shv    (ctrl_all_shv),
          .ctrl_dpe_init   (ctrl_dpe_init),
          .ctrl_all_unload (ctrl_all_unload),
          .col_vpe_sign_neg(dpe_sign_neg[c]),
          .xchg_vpe_val    (xchg_val),
          .next_vpe_val    (next_val),
          .vpe_all_val_q   (vpe_val[r*M+c])
      );
    end
  end

  // Format column 0 for output
  localparam logic signed [W_V-1:0] VEC_MAX = W_V'((1 << (EIGVEC_W - 1)) - 1);
  localparam logic signed [W_V-1:0] VEC_MIN = -W_V'(1 << (EIGVEC_W - 1));

  assign array_out_eigval = EIGVAL_W'($signed(dpe_a[0]));

  always_comb begin
    logic signed [W_V-1:0] entry;
    for (int e = 0; e < int'(N); e++) begin
      entry = $signed(vpe_val[(e/2)*M][(e%2)*2]);
      if (entry > VEC_MAX) begin
        array_out_vec[e] = EIGVEC_W'(VEC_MAX);
      end else if (entry < VEC_MIN) begin
        array_out_vec[e] = EIGVEC_W'(VEC_MIN);
      end else begin
        array_out_vec[e] = EIGVEC_W'(entry);
      end
    end
  end

endmodule
