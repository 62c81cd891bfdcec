// Bank tables and calibration

module sdw_cfg_tab
  import sdw_pkg::*;
#(
    localparam int unsigned BEAT_IDX_W = $clog2(IMG_DUAL_BEATS)
) (
    input logic clk,
    input logic rst_n,

    input logic                  beat_valid,
    input logic                  beat_bank,
    input logic [BEAT_IDX_W-1:0] beat_index,
    input logic [AXI_DATA_W-1:0] beat_data,

    output sdw_bank_tab_t  [N_BANKS-1:0] cfg_all_tab,
    output sdw_bank_dual_t [N_BANKS-1:0] cfg_all_dual,

    input  logic          drift_cfg_cal_valid,
    input  sdw_cal_req_t  drift_cfg_cal_req,
    output sdw_cal_coef_t cfg_drift_cal_coef
);

  localparam int unsigned CAL_LANES = 4;
  localparam int unsigned LANE_W = $clog2(CAL_LANES);
  localparam int unsigned CAL_WORDS = CAL_POL_ENTRIES / CAL_LANES;
  localparam int unsigned WORD_W = $clog2(CAL_WORDS);
  localparam int unsigned CAL_WORD_BITS = CAL_LANES * 2 * CAL_W;
  localparam int unsigned N_MACROS = N_BANKS * N_POL;
  localparam int unsigned MACRO_W = $clog2(N_MACROS);
  localparam int unsigned CAL_POL_BIT = CAL_ADDR_W - 1;
  localparam int unsigned BEAT_POL_BIT = WORD_W + 1;

  // Image beat map
  localparam int unsigned BEAT_CTRL = IMG_CTRL_OFS / 8;
  localparam int unsigned BEAT_GEOM = IMG_GEOM_OFS / 8;
  localparam int unsigned BEAT_SCALE = IMG_SCALE_OFS / 8;
  localparam int unsigned BEAT_MAP = IMG_MAP_OFS / 8;
  localparam int unsigned BEAT_CAL = IMG_CAL_OFS / 8;
  localparam int unsigned GEOM_BEATS = N_HALF / 2;
  localparam int unsigned BEAT_SUB = IMG_SUB_OFS / 8;
  localparam int unsigned SUB_BEATS = SUB_HALF / 2;
  localparam int unsigned SCALE_PER_BEAT = AXI_DATA_W / SCALE_W;
  localparam int unsigned SCALE_BEATS = N_CHAN / SCALE_PER_BEAT;
  localparam int unsigned MAP_PER_BEAT = AXI_DATA_W / 8;
  localparam int unsigned MAP_BEATS = N_ANT / MAP_PER_BEAT;
  localparam int unsigned CW_SWEEP_LSB = 0;
  localparam int unsigned CW_EL_LSB = 8;
  localparam int unsigned CW_REF_LSB = 16;
  localparam int unsigned MAP_VALID_BIT = 7;

  sdw_bank_tab_t [   N_BANKS-1:0]                    tab_q;
  logic          [   N_BANKS-1:0]                    dual_q;
  logic          [   N_BANKS-1:0][        N_ANT-1:0] pol_q;
  logic          [AXI_DATA_W-1:0]                    gather_q;
  logic          [BEAT_IDX_W-1:0]                    cal_beat;
  logic          [  N_MACROS-1:0]                    ram_ce;
  logic          [  N_MACROS-1:0]                    ram_we;
  logic          [  N_MACROS-1:0][       WORD_W-1:0] ram_addr;
  logic          [  N_MACROS-1:0][CAL_WORD_BITS-1:0] ram_rdata;
  logic                                              cal_write;
  logic          [   MACRO_W-1:0]                    write_macro;
  logic          [   MACRO_W-1:0]                    read_macro;

  logic                                              req_valid_q;
  sdw_cal_req_t                                      req_q;
  logic          [   MACRO_W-1:0]                    rd_macro_q;
  logic          [    LANE_W-1:0]                    rd_lane_q;

  // Write flop tables of the loading bank
  always_ff @(posedge clk) begin
    for (int b = 0; b < N_BANKS; b++) begin
      if (beat_valid && beat_bank == 1'(b)) begin
        if (beat_index == BEAT_IDX_W'(BEAT_CTRL)) begin
          tab_q[b].sweeps   <= beat_data[CW_SWEEP_LSB+:SWEEP_W];
          tab_q[b].el_steps <= beat_data[CW_EL_LSB+:EL_STEP_W];
          tab_q[b].ref_ant  <= beat_data[CW_REF_LSB+:ANT_W];
          tab_q[b].smooth   <= beat_data[IMG_SMOOTH_BIT];
        end
        for (int j = 0; j < GEOM_BEATS; j++) begin
          if (beat_index == BEAT_IDX_W'(BEAT_GEOM + j)) begin
            tab_q[b].pos_x[2*j]   <= beat_data[0+:POS_W];
            tab_q[b].pos_y[2*j]   <= beat_data[16+:POS_W];
            tab_q[b].pos_x[2*j+1] <= beat_data[32+:POS_W];
            tab_q[b].pos_y[2*j+1] <= beat_data[48+:POS_W];
          end
        end
        for (int j = 0; j < SUB_BEATS; j++) begin
          if (beat_index == BEAT_IDX_W'(BEAT_SUB + j)) begin
            tab_q[b].sub_x[2*j]   <= beat_data[0+:POS_W];
            tab_q[b].sub_y[2*j]   <= beat_data[16+:POS_W];
            tab_q[b].sub_x[2*j+1] <= beat_data[32+:POS_W];
            tab_q[b].sub_y[2*j+1] <= beat_data[48+:POS_W];
          end
        end
        for (int j = 0; j < SCALE_BEATS; j++) begin
          if (beat_index == BEAT_IDX_W'(BEAT_SCALE + j)) begin
            for (int m = 0; m < SCALE_PER_BEAT; m++) begin
              tab_q[b].scale[SCALE_PER_BEAT*j+m] <= beat_data[SCALE_W*m+:SCALE_W];
            end
          end
        end
        for (int j = 0; j < MAP_BEATS; j++) begin
          if (beat_index == BEAT_IDX_W'(BEAT_MAP + j)) begin
            for (int m = 0; m < MAP_PER_BEAT; m++) begin
              tab_q[b].map[MAP_PER_BEAT*j+m].valid <= beat_data[8*m+MAP_VALID_BIT];
              tab_q[b].map[MAP_PER_BEAT*j+m].elem  <= beat_data[8*m+:ELEM_W];
              pol_q[b][MAP_PER_BEAT*j+m]           <= beat_data[8*m+IMG_MAP_POL_BIT];
            end
          end
        end
      end
    end
  end

  // Write the mode bit of the loading bank
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dual_q <= '0;
    end else begin
      for (int b = 0; b < N_BANKS; b++) begin
        if (beat_valid && beat_bank == 1'(b) && beat_index == BEAT_IDX_W'(BEAT_CTRL)) begin
          dual_q[b] <= beat_data[IMG_DUAL_BIT];
        end
      end
    end
  end

  // Drive the polarization bits only in a dual bank, so that a single bank reads as all polarization 0
  always_comb begin
    for (int b = 0; b < N_BANKS; b++) begin
      cfg_all_dual[b].dual = dual_q[b];
      cfg_all_dual[b].pol  = pol_q[b] & {N_ANT{dual_q[b]}};
    end
  end

  assign cfg_all_tab = tab_q;

  // Gather two beats per calibration word
  assign cal_beat = beat_index - BEAT_IDX_W'(BEAT_CAL);
  assign cal_write = beat_valid && beat_index >= BEAT_IDX_W'(BEAT_CAL) && cal_beat[0];
  assign write_macro = MACRO_W'({beat_bank, cal_beat[BEAT_POL_BIT]});
  assign read_macro = MACRO_W'({req_q.bank, req_q.addr[CAL_POL_BIT]});

  always_ff @(posedge clk) begin
    if (beat_valid && !cal_beat[0]) begin
      gather_q <= beat_data;
    end
  end

  // Register calibration requests
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      req_q       <= '0;
      rd_macro_q  <= '0;
      rd_lane_q   <= '0;
    end else begin
      req_valid_q <= drift_cfg_cal_valid;
      if (drift_cfg_cal_valid) begin
        req_q <= drift_cfg_cal_req;
      end
      if (req_valid_q) begin
        rd_macro_q <= read_macro;
        rd_lane_q  <= req_q.addr[LANE_W-1:0];
      end
    end
  end

  // Share each macro between the loader and the read port
  // Macro 2 * bank + polarization holds one polarization table of one bank.
  for (genvar m = 0; m < N_MACROS; m++) begin : g_cal
    always_comb begin
      ram_ce[m]   = 1'b0;
      ram_we[m]   = 1'b0;
      ram_addr[m] = req_q.addr[LANE_W+:WORD_W];
      if (cal_write && write_macro == MACRO_W'(m)) begin
        ram_ce[m]   = 1'b1;
        ram_we[m]   = 1'b1;
        ram_addr[m] = cal_beat[1+:WORD_W];
      end else if (req_valid_q && read_macro == MACRO_W'(m)) begin
        ram_ce[m] = 1'b1;
      end
    end

    sdw_ram_sp #(
        .DEPTH(CAL_WORDS),
        .WIDTH(CAL_WORD_BITS)
    ) u_cal_ram (
        .clk  (clk),
        .ce   (ram_ce[m]),
        .we   (ram_we[m]),
        .addr (ram_addr[m]),
        .wdata({beat_data, gather_q}),
        .rdata(ram_rdata[m])
    );
  end

  logic unused_beat;
  assign unused_beat = cal_beat[BEAT_IDX_W-1];

  // Select the requested entry
  assign cfg_drift_cal_coef = ram_rdata[rd_macro_q][2*CAL_W*rd_lane_q+:2*CAL_W];

endmodule
