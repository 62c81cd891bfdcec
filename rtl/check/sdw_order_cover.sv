// Source count cover points

module sdw_order_cover
  import sdw_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      order_search_valid,
    input logic                      search_order_ready,
    input sdw_subspace_t             order_search_sub,
    input logic                      count_done,
    input logic          [SRC_W-1:0] count_d,
    input logic          [SRC_W-1:0] count_n_src
);

  logic             handoff;
  logic [SRC_W-1:0] n_src;
  logic             smooth;

  assign handoff = order_search_valid && search_order_ready;
  assign n_src   = order_search_sub.n_src;
  assign smooth  = order_search_sub.smooth;

  // Subspaces of 0 to 3 sources in each mode
  c_sources_0_plain :
  cover property (@(posedge clk) disable iff (!rst_n) handoff && n_src == 2'd0 && !smooth);

  c_sources_1_plain :
  cover property (@(posedge clk) disable iff (!rst_n) handoff && n_src == 2'd1 && !smooth);

  c_sources_2_plain :
  cover property (@(posedge clk) disable iff (!rst_n) handoff && n_src == 2'd2 && !smooth);

  c_sources_3_plain :
  cover property (@(posedge clk) disable iff (!rst_n) handoff && n_src == 2'd3 && !smooth);

  c_sources_0_smooth :
  cover property (@(posedge clk) disable iff (!rst_n) handoff && n_src == 2'd0 && smooth);

  c_sources_1_smooth :
  cover property (@(posedge clk) disable iff (!rst_n) handoff && n_src == 2'd1 && smooth);

  c_sources_2_smooth :
  cover property (@(posedge clk) disable iff (!rst_n) handoff && n_src == 2'd2 && smooth);

  c_sources_3_smooth :
  cover property (@(posedge clk) disable iff (!rst_n) handoff && n_src == 2'd3 && smooth);

  // Spread limit lowered a count
  c_spread_lowered :
  cover property (@(posedge clk) disable iff (!rst_n) count_done && count_n_src < count_d);

endmodule

bind sdw_order sdw_order_cover u_sdw_order_cover (
    .clk               (clk),
    .rst_n             (rst_n),
    .order_search_valid(order_search_valid),
    .search_order_ready(search_order_ready),
    .order_search_sub  (order_search_sub),
    .count_done        (count_done),
    .count_d           (u_count.d_q),
    .count_n_src       (count_n_src)
);
