// Drift sample buffers and receive sums

module sdw_drift_rx
  import sdw_pkg::*;
#(
    parameter int unsigned SW_DEPTH = N_ELEM * SNAP_MAX,
    localparam int unsigned REF_IDX_W = $clog2(N_REF),
    localparam int unsigned SW_ADDR_W = $clog2(SW_DEPTH),
    localparam int unsigned PREF_W = 2 * IQ_W + REF_IDX_W,
    localparam int unsigned PSW_W = 2 * IQ_W + SW_ADDR_W,
    localparam int unsigned RX_COUNT_W = SW_ADDR_W + 1,
    localparam int unsigned Z_W = 2 * IQ_W + REF_IDX_W + 1,
    localparam int unsigned W_W = 2 * IQ_W + SW_ADDR_W + 1,
    localparam int unsigned PAIRS_W = SW_ADDR_W
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          clr,
    input  logic                          restart,
    input  logic                          in_valid,
    input  sdw_ing_smp_t                  in_smp,
    input  logic                          in_dual,
    input  logic         [ REF_IDX_W-1:0] ref_rd_index,
    output logic signed  [      IQ_W-1:0] ref_rd_i,
    output logic signed  [      IQ_W-1:0] ref_rd_q,
    input  logic         [ SW_ADDR_W-1:0] sw_rd_index,
    output logic signed  [      IQ_W-1:0] sw_rd_i,
    output logic signed  [      IQ_W-1:0] sw_rd_q,
    output logic         [    PORT_W-1:0] sw_rd_port,
    output logic                          settled,
    output logic                          dual,
    output logic         [RX_COUNT_W-1:0] sw_count,
    output logic         [    PREF_W-1:0] ref_power,
    output logic         [     PSW_W-1:0] sw_power_head,
    output logic         [     PSW_W-1:0] sw_power_tail,
    output logic signed  [       Z_W-1:0] ref_step_re,
    output logic signed  [       Z_W-1:0] ref_step_im,
    output logic signed  [       W_W-1:0] pair_re,
    output logic signed  [       W_W-1:0] pair_im,
    output logic         [   PAIRS_W-1:0] pair_count,
    output logic                          saturated,
    output logic         [    PORT_W-1:0] ref_port,
    output logic         [    PORT_W-1:0] bridge_pos
);

  localparam int unsigned SQ_W = 2 * IQ_W;
  localparam logic signed [IQ_W-1:0] FULL_POS = (1 <<< (IQ_W - 1)) - 1;
  localparam logic signed [IQ_W-1:0] FULL_NEG = -FULL_POS;

  typedef struct packed {
    logic [PORT_W-1:0]      port;
    logic signed [IQ_W-1:0] q;
    logic signed [IQ_W-1:0] i;
  } sw_entry_t;

  logic signed [      IQ_W-1:0] ref_i_q       [   N_REF];
  logic signed [      IQ_W-1:0] ref_q_q       [   N_REF];
  sw_entry_t                    sw_q          [SW_DEPTH];
  logic        [ REF_IDX_W-1:0] ref_count_q;
  logic        [RX_COUNT_W-1:0] sw_count_q;
  logic                         ref_seen_q;
  logic                         dual_q;
  logic signed [      IQ_W-1:0] prev_i_q;
  logic signed [      IQ_W-1:0] prev_q_q;

  logic                         take_ref;
  logic                         take_sw;
  logic                         full_scale;
  sw_entry_t                    partner;
  logic                         partner_match;
  logic        [    PORT_W-1:0] in_port;
  logic        [RX_COUNT_W-1:0] sweep_len;
  logic                         first_sweep;
  logic        [ SW_ADDR_W-1:0] next_count;
  logic signed [      IQ_W-1:0] mate_i;
  logic signed [      IQ_W-1:0] mate_q;

  // Product stage
  logic                         ref_s1;
  logic                         sw_s1;
  logic                         head_s1;
  logic                         pair_s1;
  logic        [      SQ_W-1:0] power_s1;
  logic signed [        SQ_W:0] re_s1;
  logic signed [        SQ_W:0] im_s1;
  logic        [      SQ_W-1:0] sq_i_s0;
  logic        [      SQ_W-1:0] sq_q_s0;
  logic signed [      SQ_W-1:0] prod_a_s0;
  logic signed [      SQ_W-1:0] prod_b_s0;
  logic signed [      SQ_W-1:0] prod_c_s0;
  logic signed [      SQ_W-1:0] prod_d_s0;
  logic                         ref_s0;
  logic                         sw_s0;
  logic                         head_s0;
  logic                         pair_s0;

  assign take_ref = in_valid && !in_smp.eop && in_smp.ref_smp;
  assign take_sw = in_valid && !in_smp.eop && !in_smp.ref_smp;

  // Full scale is either rail, or one step inside the negative rail
  assign full_scale = (in_smp.i >= FULL_POS) || (in_smp.i <= FULL_NEG) ||
                      (in_smp.q >= FULL_POS) || (in_smp.q <= FULL_NEG);

  // Find the partner one sweep back
  // The mode is taken from the job's earlier beats, because every job starts with its reference
  // samples and no switched sample is ever the first beat of a job.
  assign in_port = {in_smp.pol, in_smp.elem};
  assign sweep_len = dual_q ? RX_COUNT_W'(SWEEP_DUAL) : RX_COUNT_W'(SWEEP_SINGLE);
  assign first_sweep = sw_count_q < sweep_len;
  assign next_count = SW_ADDR_W'(sw_count_q) + SW_ADDR_W'(take_sw);
  assign partner_match = !first_sweep && (partner.port == in_port);

  // Read the partner a cycle early to keep the buffer mux out of the multiply cycle
  always_ff @(posedge clk) begin
    partner <= sw_q[next_count-SW_ADDR_W'(sweep_len)];
  end
  assign mate_i = in_smp.ref_smp ? prev_i_q : partner.i;
  assign mate_q = in_smp.ref_smp ? prev_q_q : partner.q;

  // Count samples and note the mode, reference port and bridge position
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_count_q <= '0;
      sw_count_q  <= '0;
      ref_seen_q  <= 1'b0;
      saturated   <= 1'b0;
      dual_q      <= 1'b0;
    end else if (clr || restart) begin
      ref_count_q <= '0;
      sw_count_q  <= '0;
      ref_seen_q  <= 1'b0;
      saturated   <= 1'b0;
    end else begin
      if (in_valid) begin
        dual_q <= in_dual;
      end
      if (take_ref) begin
        ref_count_q <= ref_count_q + 1'b1;
        ref_seen_q  <= 1'b1;
      end
      if (take_sw) begin
        sw_count_q <= sw_count_q + 1'b1;
      end
      if ((take_ref || take_sw) && full_scale) begin
        saturated <= 1'b1;
      end
    end
  end

  // Store samples
  always_ff @(posedge clk) begin
    if (take_ref) begin
      ref_i_q[ref_count_q] <= in_smp.i;
      ref_q_q[ref_count_q] <= in_smp.q;
      prev_i_q             <= in_smp.i;
      prev_q_q             <= in_smp.q;
      ref_port             <= in_port;
    end
    if (take_sw) begin
      sw_q[SW_ADDR_W'(sw_count_q)] <= '{port: in_port, q: in_smp.q, i: in_smp.i};
      if (first_sweep && in_port == ref_port) begin
        bridge_pos <= PORT_W'(sw_count_q);
      end
    end
  end

  // Form powers and products
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_s0  <= 1'b0;
      sw_s0   <= 1'b0;
      head_s0 <= 1'b0;
      pair_s0 <= 1'b0;
      ref_s1  <= 1'b0;
      sw_s1   <= 1'b0;
      head_s1 <= 1'b0;
      pair_s1 <= 1'b0;
    end else if (clr) begin
      ref_s0  <= 1'b0;
      sw_s0   <= 1'b0;
      head_s0 <= 1'b0;
      pair_s0 <= 1'b0;
      ref_s1  <= 1'b0;
      sw_s1   <= 1'b0;
      head_s1 <= 1'b0;
      pair_s1 <= 1'b0;
    end else begin
      ref_s0  <= take_ref;
      sw_s0   <= take_sw;
      head_s0 <= take_sw && first_sweep;
      pair_s0 <= (take_ref && ref_seen_q) || (take_sw && partner_match);
      ref_s1  <= ref_s0;
      sw_s1   <= sw_s0;
      head_s1 <= head_s0;
      pair_s1 <= pair_s0;
    end
  end

  always_ff @(posedge clk) begin
    sq_i_s0   <= SQ_W'(SQ_W'(in_smp.i) * SQ_W'(in_smp.i));
    sq_q_s0   <= SQ_W'(SQ_W'(in_smp.q) * SQ_W'(in_smp.q));
    prod_a_s0 <= in_smp.i * mate_i;
    prod_b_s0 <= in_smp.q * mate_q;
    prod_c_s0 <= in_smp.q * mate_i;
    prod_d_s0 <= in_smp.i * mate_q;
  end

  always_ff @(posedge clk) begin
    power_s1 <= sq_i_s0 + sq_q_s0;
    re_s1    <= (SQ_W + 1)'(prod_a_s0) + (SQ_W + 1)'(prod_b_s0);
    im_s1    <= (SQ_W + 1)'(prod_c_s0) - (SQ_W + 1)'(prod_d_s0);
  end

  // Accumulate the sums
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_power     <= '0;
      sw_power_head <= '0;
      sw_power_tail <= '0;
      ref_step_re   <= '0;
      ref_step_im   <= '0;
      pair_re       <= '0;
      pair_im       <= '0;
      pair_count    <= '0;
    end else if (clr || restart) begin
      ref_power     <= '0;
      sw_power_head <= '0;
      sw_power_tail <= '0;
      ref_step_re   <= '0;
      ref_step_im   <= '0;
      pair_re       <= '0;
      pair_im       <= '0;
      pair_count    <= '0;
    end else begin
      if (ref_s1) begin
        ref_power <= ref_power + PREF_W'(power_s1);
        if (pair_s1) begin
          ref_step_re <= ref_step_re + Z_W'(re_s1);
          ref_step_im <= ref_step_im + Z_W'(im_s1);
        end
      end
      if (head_s1) begin
        sw_power_head <= sw_power_head + PSW_W'(power_s1);
      end else if (sw_s1) begin
        sw_power_tail <= sw_power_tail + PSW_W'(power_s1);
      end
      if (sw_s1) begin
        if (pair_s1) begin
          pair_re    <= pair_re + W_W'(re_s1);
          pair_im    <= pair_im + W_W'(im_s1);
          pair_count <= pair_count + 1'b1;
        end
      end
    end
  end

  assign settled    = !ref_s0 && !sw_s0 && !ref_s1 && !sw_s1;
  assign ref_rd_i   = ref_i_q[ref_rd_index];
  assign ref_rd_q   = ref_q_q[ref_rd_index];
  assign sw_rd_i    = sw_q[sw_rd_index].i;
  assign sw_rd_q    = sw_q[sw_rd_index].q;
  assign sw_rd_port = sw_q[sw_rd_index].port;
  assign dual       = dual_q;
  assign sw_count   = sw_count_q;

endmodule
