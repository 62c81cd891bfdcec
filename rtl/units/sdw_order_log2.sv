// Pipelined fixed-point log2

module sdw_order_log2 #(
    parameter  int unsigned IN_W  = 36,
    parameter  int unsigned TAG_W = 5,
    localparam int unsigned OUT_W = 18
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             clr,
    input  logic             in_valid,
    input  logic [ IN_W-1:0] in_value,
    input  logic [TAG_W-1:0] in_tag,
    output logic             out_valid,
    output logic [OUT_W-1:0] out_log,
    output logic [TAG_W-1:0] out_tag
);

  localparam int unsigned EXP_W = $clog2(IN_W);
  localparam int unsigned MANT_W = 16;
  localparam int unsigned INDEX_W = 6;
  localparam int unsigned REM_W = MANT_W - INDEX_W;
  localparam int unsigned TABLE_W = 17;
  localparam int unsigned SLOPE_W = 11;
  localparam int unsigned PROD_W = SLOPE_W + REM_W;
  localparam int unsigned OUT_SHIFT = 4;
  localparam int unsigned STAGES = 4;
  localparam int unsigned ENTRIES = (1 << INDEX_W) + 1;

  // log2(1 + i/64) with 16 fraction bits
  localparam logic [TABLE_W-1:0] LOG_TABLE[ENTRIES] = '{
      17'd0,
      17'd1466,
      17'd2909,
      17'd4331,
      17'd5732,
      17'd7112,
      17'd8473,
      17'd9814,
      17'd11136,
      17'd12440,
      17'd13727,
      17'd14996,
      17'd16248,
      17'd17484,
      17'd18704,
      17'd19909,
      17'd21098,
      17'd22272,
      17'd23433,
      17'd24579,
      17'd25711,
      17'd26830,
      17'd27936,
      17'd29029,
      17'd30109,
      17'd31178,
      17'd32234,
      17'd33279,
      17'd34312,
      17'd35334,
      17'd36346,
      17'd37346,
      17'd38336,
      17'd39316,
      17'd40286,
      17'd41246,
      17'd42196,
      17'd43137,
      17'd44068,
      17'd44990,
      17'd45904,
      17'd46809,
      17'd47705,
      17'd48593,
      17'd49472,
      17'd50344,
      17'd51207,
      17'd52063,
      17'd52911,
      17'd53751,
      17'd54584,
      17'd55410,
      17'd56229,
      17'd57040,
      17'd57845,
      17'd58643,
      17'd59434,
      17'd60219,
      17'd60997,
      17'd61769,
      17'd62534,
      17'd63294,
      17'd64047,
      17'd64794,
      17'd65536
  };

  logic [ STAGES-1:0] valid_q;
  logic [  TAG_W-1:0] tag_q         [STAGES];
  logic [  EXP_W-1:0] lead;
  logic [ MANT_W-1:0] aligned;
  logic [  EXP_W-1:0] norm_exp_q;
  logic [ MANT_W-1:0] norm_mant_q;
  logic [  EXP_W-1:0] table_exp_q;
  logic [TABLE_W-1:0] table_base_q;
  logic [SLOPE_W-1:0] table_slope_q;
  logic [  REM_W-1:0] table_rem_q;
  logic [  EXP_W-1:0] interp_exp_q;
  logic [TABLE_W-1:0] interp_base_q;
  logic [ PROD_W-1:0] interp_prod_q;
  logic [  INDEX_W:0] table_index;

  // Advance the valid chain
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (clr) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      tag_q[0] <= in_tag;
    end
    for (int s = 1; s < STAGES; s++) begin
      if (valid_q[s-1]) begin
        tag_q[s] <= tag_q[s-1];
      end
    end
  end

  // Find the leading one, zero taken as one
  always_comb begin
    lead = '0;
    for (int b = 0; b < IN_W; b++) begin
      if (in_value[b]) begin
        lead = EXP_W'(b);
      end
    end
  end

  // Align the bits below the leading one
  assign aligned = MANT_W'({in_value, MANT_W'(0)} >> lead);

  always_ff @(posedge clk) begin
    if (in_valid) begin
      norm_exp_q  <= lead;
      norm_mant_q <= aligned;
    end
  end

  // Read the table pair
  assign table_index = {1'b0, norm_mant_q[MANT_W-1-:INDEX_W]};

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      table_exp_q   <= norm_exp_q;
      table_base_q  <= LOG_TABLE[table_index];
      table_slope_q <= SLOPE_W'(LOG_TABLE[table_index+1] - LOG_TABLE[table_index]);
      table_rem_q   <= norm_mant_q[REM_W-1:0];
    end
  end

  // Interpolate
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      interp_exp_q  <= table_exp_q;
      interp_base_q <= table_base_q;
      interp_prod_q <= PROD_W'(table_slope_q) * PROD_W'(table_rem_q);
    end
  end

  // Add the exponent and round to 12 fraction bits
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      out_log <= OUT_W'(({interp_exp_q, MANT_W'(0)} + (EXP_W + MANT_W)'(interp_base_q) +
                         (EXP_W + MANT_W)'(interp_prod_q >> REM_W) +
                         (EXP_W + MANT_W)'(1 << (OUT_SHIFT - 1))) >> OUT_SHIFT);
    end
  end

  assign out_valid = valid_q[STAGES-1];
  assign out_tag   = tag_q[STAGES-1];

endmodule
