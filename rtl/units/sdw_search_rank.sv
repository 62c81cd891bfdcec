// Keep the three first candidates by cost and raster key

module sdw_search_rank
  import sdw_pkg::*;
#(
    parameter int unsigned KEY_W  = 12,
    parameter int unsigned LIST_N = 3,
    parameter int unsigned CAND_N = 4
) (
    input  logic                     list_valid[LIST_N],
    input  logic signed [COST_W-1:0] list_cost [LIST_N],
    input  logic        [ KEY_W-1:0] list_key  [LIST_N],
    input  logic                     cand_valid[CAND_N],
    input  logic signed [COST_W-1:0] cand_cost [CAND_N],
    input  logic        [ KEY_W-1:0] cand_key  [CAND_N],
    output logic                     next_valid[LIST_N],
    output logic signed [COST_W-1:0] next_cost [LIST_N],
    output logic        [ KEY_W-1:0] next_key  [LIST_N]
);

  localparam int unsigned ALL_N = LIST_N + CAND_N;
  localparam int unsigned RANK_W = $clog2(ALL_N + 1);

  logic                     all_valid[ALL_N];
  logic signed [COST_W-1:0] all_cost [ALL_N];
  logic        [ KEY_W-1:0] all_key  [ALL_N];
  logic                     ahead    [ALL_N] [ALL_N];
  logic        [RANK_W-1:0] rank     [ALL_N];

  // Gather list and candidates, list first
  always_comb begin
    for (int i = 0; i < LIST_N; i++) begin
      all_valid[i] = list_valid[i];
      all_cost[i]  = list_cost[i];
      all_key[i]   = list_key[i];
    end
    for (int c = 0; c < CAND_N; c++) begin
      all_valid[LIST_N+c] = cand_valid[c];
      all_cost[LIST_N+c]  = cand_cost[c];
      all_key[LIST_N+c]   = cand_key[c];
    end
  end

  // Order every pair: valid first, then cost, then key, then slot
  always_comb begin
    for (int x = 0; x < ALL_N; x++) begin
      for (int y = 0; y < ALL_N; y++) begin
        if (x == y) begin
          ahead[x][y] = 1'b0;
        end else if (all_valid[x] != all_valid[y]) begin
          ahead[x][y] = all_valid[x];
        end else if (all_valid[x] && all_cost[x] != all_cost[y]) begin
          ahead[x][y] = all_cost[x] < all_cost[y];
        end else if (all_valid[x] && all_key[x] != all_key[y]) begin
          ahead[x][y] = all_key[x] < all_key[y];
        end else begin
          ahead[x][y] = x < y;
        end
      end
    end
  end

  // Count the entries ahead of each
  always_comb begin
    for (int y = 0; y < ALL_N; y++) begin
      rank[y] = '0;
      for (int x = 0; x < ALL_N; x++) begin
        rank[y] = rank[y] + RANK_W'(ahead[x][y]);
      end
    end
  end

  // Select the first three
  always_comb begin
    for (int m = 0; m < LIST_N; m++) begin
      next_valid[m] = 1'b0;
      next_cost[m]  = '0;
      next_key[m]   = '0;
      for (int y = 0; y < ALL_N; y++) begin
        if (rank[y] == RANK_W'(m)) begin
          next_valid[m] = all_valid[y];
          next_cost[m]  = all_cost[y];
          next_key[m]   = all_key[y];
        end
      end
    end
  end

endmodule
