// Context tag lookup

module sdw_ctx_lookup
  import sdw_pkg::*;
#(
    parameter int unsigned TICK_CYCLES = CTX_TICK_CYCLES,
    parameter int unsigned SWEEP_LOG2  = CTX_SWEEP_LOG2
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   sched_all_abort,
    input  logic                   cfg_ctx_epoch_wrap,
    input  logic                   cfg_ctx_epoch_zero,
    input  logic                   lookup_start,
    input  logic [ DEV_ADDR_W-1:0] lookup_addr,
    input  logic [    EPOCH_W-1:0] lookup_epoch,
    input  logic [       TS_W-1:0] lookup_timestamp,
    input  logic [      AGE_W-1:0] lookup_age_limit,
    input  logic [   FORGET_W-1:0] lookup_forget,
    input  logic [     SNAP_W-1:0] lookup_n_snap,
    input  logic [    COUNT_W-1:0] lookup_min_count,
    input  logic                   lookup_force_acc,
    input  logic                   lookup_hold,
    input  logic                   pin_front_valid,
    input  logic [CTX_INDEX_W-1:0] pin_front_index,
    input  logic                   pin_back_valid,
    input  logic [CTX_INDEX_W-1:0] pin_back_index,
    input  logic                   drop_front_valid,
    input  logic [CTX_INDEX_W-1:0] drop_front_index,
    input  logic                   drop_back_valid,
    input  logic [CTX_INDEX_W-1:0] drop_back_index,
    output logic                   lookup_commit,
    output logic [CTX_INDEX_W-1:0] lookup_index,
    output logic                   lookup_restart,
    output logic                   lookup_solve,
    output logic [    COUNT_W-1:0] lookup_count
);

  localparam int unsigned N_CTX = CTX_SETS * CTX_WAYS;
  localparam int unsigned TAG_RAMS = 2;
  localparam int unsigned TAG_RAM_W = 256;
  localparam int unsigned TAG_HALF_W = TAG_RAM_W / 2;
  localparam int unsigned TICK_W = (TICK_CYCLES > 1) ? $clog2(TICK_CYCLES) : 1;
  localparam int unsigned RANK_W = CTX_WAY_W;

  // Tag word
  typedef struct packed {
    logic [DEV_ADDR_W-1:0] addr;
    logic [EPOCH_W-1:0]    epoch;
    logic [COUNT_W-1:0]    count;
    logic [TS_W-1:0]       timestamp;
  } tag_word_t;

  localparam int unsigned TAG_WORD_W = $bits(tag_word_t);

  typedef enum logic [2:0] {
    L_IDLE,
    L_READ,
    L_COMPARE,
    L_STALE,
    L_COMMIT
  } lookup_state_e;

  lookup_state_e state_q;

  // Job fields held for the lookup
  logic [DEV_ADDR_W-1:0] addr_q;
  logic [EPOCH_W-1:0] epoch_q;
  logic [TS_W-1:0] timestamp_q;
  logic [AGE_W-1:0] age_limit_q;
  logic [FORGET_W-1:0] forget_q;
  logic [SNAP_W-1:0] n_snap_q;
  logic [COUNT_W-1:0] min_count_q;
  logic force_acc_q;
  logic [CTX_SET_W-1:0] set_q;

  // Per-way compare results
  logic [CTX_WAYS-1:0] match_q;
  logic [CTX_WAYS-1:0] epoch_equal_q;
  logic [CTX_WAYS-1:0][TS_W-1:0] age_q;
  logic [CTX_WAYS-1:0][COUNT_W:0] forgotten_q;
  logic [CTX_WAYS-1:0] stale_q;
  logic [CTX_WAYS-1:0][COUNT_W-1:0] merged_count_q;

  // Flop tables
  logic [N_CTX-1:0] valid_q;
  logic [N_CTX-1:0] used_q;
  logic [CTX_SETS-1:0][CTX_WAYS-1:0][RANK_W-1:0] rank_q;
  logic wrap_q;
  logic wrap_pending_q;
  logic wrap_now;
  logic pre_wrap_job;

  // Wrap sweep timer
  logic [TICK_W-1:0] tick_count_q;
  logic [SWEEP_LOG2-1:0] sweep_count_q;
  logic tick;
  logic sweep;

  // Tag RAMs
  logic [TAG_RAMS-1:0] tag_ce;
  logic [TAG_RAMS-1:0] tag_we;
  logic [TAG_RAMS-1:0][TAG_RAM_W-1:0] tag_wdata;
  logic [TAG_RAMS-1:0][TAG_RAM_W-1:0] tag_rdata;
  tag_word_t [CTX_WAYS-1:0] way_word;

  // Commit decision
  logic [CTX_WAYS-1:0] set_valid;
  logic [CTX_WAYS-1:0] set_pinned;
  logic [CTX_WAYS-1:0] hit_vec;
  logic hit;
  logic victim_pinned;
  logic waiting;
  logic [CTX_WAY_W-1:0] chosen;
  logic merge;
  logic [COUNT_W-1:0] new_count;
  logic commit;
  logic [CTX_INDEX_W-1:0] chosen_index;
  tag_word_t new_word;
  logic [N_CTX-1:0] pinned_vec;

  // Fold the address into a set index
  function automatic logic [CTX_SET_W-1:0] fold_set(input logic [DEV_ADDR_W-1:0] addr);
    logic [CTX_SET_W-1:0] folded;
    folded = '0;
    for (int slice = 0; slice < DEV_ADDR_W / CTX_SET_W; slice++) begin
      folded = folded ^ addr[slice*CTX_SET_W+:CTX_SET_W];
    end
    return folded;
  endfunction

  // Sequence the lookup
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= L_IDLE;
    end else if (sched_all_abort) begin
      state_q <= L_IDLE;
    end else begin
      unique case (state_q)
        L_IDLE:    if (lookup_start) state_q <= L_READ;
        L_READ:    state_q <= L_COMPARE;
        L_COMPARE: state_q <= L_STALE;
        L_STALE:   state_q <= L_COMMIT;
        L_COMMIT:  if (commit) state_q <= L_IDLE;
        default:   state_q <= L_IDLE;
      endcase
    end
  end

  // Capture the job
  always_ff @(posedge clk) begin
    if (state_q == L_IDLE && lookup_start) begin
      addr_q      <= lookup_addr;
      epoch_q     <= lookup_epoch;
      timestamp_q <= lookup_timestamp;
      age_limit_q <= lookup_age_limit;
      forget_q    <= lookup_forget;
      n_snap_q    <= lookup_n_snap;
      min_count_q <= lookup_min_count;
      force_acc_q <= lookup_force_acc;
      set_q       <= fold_set(lookup_addr);
    end
  end

  // Read and write the tag words of the set
  for (genvar ram = 0; ram < TAG_RAMS; ram++) begin : g_tag_ram
    assign tag_ce[ram] = (state_q == L_READ) || tag_we[ram];
    assign tag_we[ram] = commit && (chosen[CTX_WAY_W-1] == ram[0]);

    sdw_ram_sp #(
        .DEPTH(CTX_SETS),
        .WIDTH(TAG_RAM_W)
    ) u_tag_ram (
        .clk  (clk),
        .ce   (tag_ce[ram]),
        .we   (tag_we[ram]),
        .addr (set_q),
        .wdata(tag_wdata[ram]),
        .rdata(tag_rdata[ram])
    );

    for (genvar half = 0; half < 2; half++) begin : g_way
      assign way_word[2*ram+half] = tag_word_t'(tag_rdata[ram][half*TAG_HALF_W+:TAG_WORD_W]);
    end
  end

  // Compare the four ways
  always_ff @(posedge clk) begin
    if (state_q == L_COMPARE) begin
      for (int way = 0; way < CTX_WAYS; way++) begin
        match_q[way]       <= (way_word[way].addr == addr_q);
        epoch_equal_q[way] <= (way_word[way].epoch == epoch_q);
        age_q[way]         <= timestamp_q - way_word[way].timestamp;
        forgotten_q[way]   <= {1'b0, way_word[way].count} - {1'b0, way_word[way].count >> forget_q};
      end
    end
  end

  // Age and merged count
  always_ff @(posedge clk) begin
    if (state_q == L_STALE) begin
      for (int way = 0; way < CTX_WAYS; way++) begin
        logic [COUNT_W+1:0] sum;
        stale_q[way] <= !epoch_equal_q[way] || (age_q[way] > TS_W'(age_limit_q));
        sum = {1'b0, forgotten_q[way]} + ((COUNT_W + 2)'(n_snap_q) << COUNT_FRAC);
        merged_count_q[way] <= (sum > (COUNT_W + 2)'({COUNT_W{1'b1}})) ? {COUNT_W{1'b1}} :
            COUNT_W'(sum);
      end
    end
  end

  // Place a pending wrap before the first job granted after it
  // Only jobs of epoch 0xFFFF can be in flight at the flip to epoch 0, and while epoch 0 is active
  // those are exactly the jobs granted before the flip. Every other job looks up after the wrap.
  assign pre_wrap_job = (epoch_q == '1) && cfg_ctx_epoch_zero;
  assign wrap_now = wrap_pending_q && !pre_wrap_job;

  // Choose the hit way or a victim
  // Pins are left out of the choice, so the victim depends only on the order of lookups. A victim
  // pinned by the job in write-back holds the commit until that write-back ends.
  always_comb begin
    for (int way = 0; way < CTX_WAYS; way++) begin
      set_valid[way]  = valid_q[{set_q, CTX_WAY_W'(way)}] && !wrap_now;
      set_pinned[way] = pin_back_valid && (pin_back_index == {set_q, CTX_WAY_W'(way)});
    end
    hit_vec = set_valid & match_q;
    hit = |hit_vec;
    chosen = '0;
    if (hit) begin
      for (int way = CTX_WAYS - 1; way >= 0; way--) begin
        if (hit_vec[way]) chosen = CTX_WAY_W'(way);
      end
    end else if (!(&set_valid)) begin
      for (int way = CTX_WAYS - 1; way >= 0; way--) begin
        if (!set_valid[way]) chosen = CTX_WAY_W'(way);
      end
    end else if (|stale_q) begin
      for (int way = CTX_WAYS - 1; way >= 0; way--) begin
        if (stale_q[way]) chosen = CTX_WAY_W'(way);
      end
    end else begin
      for (int way = 0; way < CTX_WAYS; way++) begin
        if (rank_q[set_q][way] == RANK_W'(CTX_WAYS - 1)) chosen = CTX_WAY_W'(way);
      end
    end
    victim_pinned = !hit && set_pinned[chosen];
  end

  assign waiting = (state_q == L_COMMIT) && victim_pinned;

  assign merge = hit && !stale_q[chosen];
  assign new_count = merge ? merged_count_q[chosen] : COUNT_W'(n_snap_q) << COUNT_FRAC;
  assign commit = (state_q == L_COMMIT) && !waiting && !lookup_hold && !wrap_q && !sweep &&
      !sched_all_abort;
  assign chosen_index = {set_q, chosen};

  assign lookup_commit = commit;
  assign lookup_index = chosen_index;
  assign lookup_restart = !merge;
  assign lookup_count = new_count;
  assign lookup_solve = (new_count >= min_count_q) && !force_acc_q;

  // Build the tag RAM words
  assign new_word = '{addr: addr_q, epoch: epoch_q, count: new_count, timestamp: timestamp_q};

  always_comb begin
    tag_wdata = tag_rdata;
    for (int ram = 0; ram < TAG_RAMS; ram++) begin
      for (int half = 0; half < 2; half++) begin
        tag_wdata[ram][half*TAG_HALF_W+:TAG_HALF_W] =
            TAG_HALF_W'(tag_rdata[ram][half*TAG_HALF_W+:TAG_WORD_W]);
        if (chosen == CTX_WAY_W'(2 * ram + half)) begin
          tag_wdata[ram][half*TAG_HALF_W+:TAG_HALF_W] = TAG_HALF_W'(new_word);
        end
      end
    end
  end

  // Count microsecond ticks to the wrap sweep
  assign tick  = (tick_count_q == TICK_W'(TICK_CYCLES - 1));
  assign sweep = tick && (&sweep_count_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_count_q  <= '0;
      sweep_count_q <= '0;
    end else begin
      tick_count_q <= tick ? '0 : tick_count_q + 1'b1;
      if (tick) begin
        sweep_count_q <= sweep_count_q + 1'b1;
      end
    end
  end

  // Decode the pinned contexts
  always_comb begin
    pinned_vec = '0;
    if (pin_front_valid) pinned_vec[pin_front_index] = 1'b1;
    if (pin_back_valid) pinned_vec[pin_back_index] = 1'b1;
  end

  // Update valid and used bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      used_q  <= '0;
    end else begin
      if (commit && wrap_now) begin
        valid_q <= '0;
      end
      if (commit) begin
        valid_q[chosen_index] <= 1'b1;
        used_q[chosen_index]  <= 1'b1;
      end
      if (sweep) begin
        valid_q <= valid_q & (used_q | pinned_vec);
        used_q  <= '0;
      end

      // A second wrap with the first still pending comes after every job of the first wrap's old
      // epoch has retired, so the first wrap's invalidation can be made at once.
      if (wrap_q && wrap_pending_q) begin
        valid_q <= '0;
      end
      if (drop_front_valid) valid_q[drop_front_index] <= 1'b0;
      if (drop_back_valid) valid_q[drop_back_index] <= 1'b0;
    end
  end

  // Register the epoch wrap
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrap_q         <= 1'b0;
      wrap_pending_q <= 1'b0;
    end else begin
      wrap_q <= cfg_ctx_epoch_wrap;
      if (wrap_q) begin
        wrap_pending_q <= 1'b1;
      end else if (commit && wrap_now) begin
        wrap_pending_q <= 1'b0;
      end
    end
  end

  // Move the chosen way to the front of the LRU order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int set = 0; set < CTX_SETS; set++) begin
        for (int way = 0; way < CTX_WAYS; way++) begin
          rank_q[set][way] <= RANK_W'(way);
        end
      end
    end else if (commit) begin
      for (int way = 0; way < CTX_WAYS; way++) begin
        if (CTX_WAY_W'(way) == chosen) begin
          rank_q[set_q][way] <= '0;
        end else if (rank_q[set_q][way] < rank_q[set_q][chosen]) begin
          rank_q[set_q][way] <= rank_q[set_q][way] + 1'b1;
        end
      end
    end
  end

endmodule
