// Steer output assertions

module sdw_steer_chk
  import sdw_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             search_steer_load,
    input logic                             search_steer_clear,
    input logic           [STEER_LANES-1:0] search_steer_valid,
    input logic           [STEER_LANES-1:0] steer_search_valid,
    input sdw_steer_vec_t [STEER_LANES-1:0] steer_search_vec,
    input logic                             smooth_q
);

  localparam int unsigned STEER_LAT = 13;
  localparam logic signed [STEER_W-1:0] STEER_ONE = STEER_W'(1 << STEER_FRAC);
  localparam logic [STEER_W-1:0] CENTRE_VALUE = STEER_W'(92682);

  logic [STEER_LAT-1:0] busy_q;

  // Track points in flight on either lane
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else if (search_steer_clear) begin
      busy_q <= '0;
    end else begin
      busy_q <= {busy_q[STEER_LAT-2:0], |search_steer_valid};
    end
  end

  // A load never meets a point in flight
  assert property (@(posedge clk) disable iff (!rst_n) search_steer_load && !search_steer_clear |-> busy_q == '0)
  else $error("steer: job load with points in flight");

  for (genvar lane = 0; lane < STEER_LANES; lane++) begin : g_lane

    // Every value lies within one
    for (genvar k = 0; k < N_HALF; k++) begin : g_elem
      assert property (@(posedge clk) disable iff (!rst_n) steer_search_valid[lane] |-> $signed(
          steer_search_vec[lane].cos_psi[k]
      ) <= STEER_ONE && $signed(
          steer_search_vec[lane].cos_psi[k]
      ) >= -STEER_ONE && $signed(
          steer_search_vec[lane].sin_psi[k]
      ) <= STEER_ONE && $signed(
          steer_search_vec[lane].sin_psi[k]
      ) >= -STEER_ONE)
      else $error("steer: lane %0d element %0d outside one", lane, k);
    end

    // Keep the fixed lanes of smoothing mode
    assert property (@(posedge clk) disable iff (!rst_n)
      steer_search_valid[lane] && smooth_q |->
        steer_search_vec[lane].cos_psi[SUB_CENTRE] == CENTRE_VALUE &&
        steer_search_vec[lane].sin_psi[SUB_CENTRE] == '0)
    else $error("steer: lane %0d centre entry wrong in smoothing mode", lane);

    for (genvar k = SUB_CENTRE + 1; k < N_HALF; k++) begin : g_spare
      assert property (@(posedge clk) disable iff (!rst_n)
        steer_search_valid[lane] && smooth_q |->
          steer_search_vec[lane].cos_psi[k] == '0 && steer_search_vec[lane].sin_psi[k] == '0)
      else $error("steer: lane %0d element %0d not zero in smoothing mode", lane, k);
    end
  end

endmodule

bind sdw_steer sdw_steer_chk u_sdw_steer_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .search_steer_load (search_steer_load),
    .search_steer_clear(search_steer_clear),
    .search_steer_valid(search_steer_valid),
    .steer_search_valid(steer_search_valid),
    .steer_search_vec  (steer_search_vec),
    .smooth_q          (smooth_q)
);
