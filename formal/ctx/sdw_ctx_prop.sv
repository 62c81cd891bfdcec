// Context store ordering properties

module sdw_ctx_prop
  import sdw_pkg::*;
#(
    parameter int unsigned TAG_ID_W = 3,
    parameter int unsigned GROUPS   = CTX_GROUPS,
    parameter int unsigned BEATS    = MAT_BEATS,
    parameter int unsigned ENTRIES  = N_UPPER
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         sched_all_abort,
    input logic [         TAG_ID_W-1:0] watch_tag,
    input logic                         lookup_commit,
    input logic                         lookup_hit,
    input logic                         lookup_restart,
    input logic                         lookup_waiting,
    input logic [      CTX_INDEX_W-1:0] lookup_victim,
    input logic [      CTX_INDEX_W-1:0] lookup_index,
    input logic [         TAG_ID_W-1:0] lookup_tag,
    input logic                         front_pinned,
    input logic                         front_reading,
    input logic                         front_waiting,
    input logic                         front_held,
    input logic                         front_restart,
    input logic [      CTX_INDEX_W-1:0] front_index,
    input logic                         read_issue,
    input logic                         merge_start,
    input logic                         back_busy,
    input logic                         back_started,
    input logic [      CTX_INDEX_W-1:0] back_index,
    input logic                         back_merge,
    input logic                         back_forward,
    input logic                         back_issuing,
    input logic                         back_merging,
    input logic                         back_finishing,
    input logic                         back_writing,
    input logic [                  4:0] back_step,
    input logic                         wbuf_valid,
    input logic                         wrap_now,
    input logic                         context_use,
    input logic                         merge_done,
    input logic                         written,
    input logic [           GROUPS-1:0] ram_write,
    input logic [      CTX_INDEX_W-1:0] ram_addr,
    input logic [CTX_SETS*CTX_WAYS-1:0] valid
);

  localparam int unsigned N_TAGS = 1 << TAG_ID_W;
  localparam logic [1:0] JOB_THIRD = 2'd3;

  // Write-back beat in which group g is complete
  function automatic int unsigned group_beat(input int unsigned g);
    int unsigned last;
    last = g * CTX_GROUP_ENTRIES + CTX_GROUP_ENTRIES - 1;
    if (last > ENTRIES - 1) last = ENTRIES - 1;
    return last / MAT_LANES;
  endfunction

  // Watched tag and the copies that hold its latest merged matrix
  logic back_tag_watched;
  logic [TAG_ID_W-1:0] front_tag_q;
  logic [TAG_ID_W-1:0] back_tag_q;
  logic merging_q;
  logic wbuf_fresh_q;
  logic [CTX_WAYS-1:0][GROUPS-1:0] ram_fresh_q;
  logic [GROUPS-1:0] read_fresh_q;

  // Abort bookkeeping
  logic drop_front_q;
  logic drop_back_q;
  logic [CTX_INDEX_W-1:0] drop_front_index_q;
  logic [CTX_INDEX_W-1:0] drop_back_index_q;
  logic abort_front_q;
  logic abort_back_q;
  logic written_q;
  logic finishing_q;
  logic [4:0] finish_count_q;

  // Cover bookkeeping
  logic [N_TAGS-1:0][1:0] tag_chain_q;
  logic [1:0] front_chain_q;
  logic [1:0] back_chain_q;
  logic [1:0] lookup_chain;
  logic waited_q;
  logic [CTX_INDEX_W-1:0] waited_index_q;

  // Ghost tag of each way of set 0
  logic [CTX_WAYS-1:0][TAG_ID_W-1:0] way_tag_q;
  logic [CTX_WAYS-1:0] way_in_flight;
  logic front_watched;
  logic ways_unique;
  logic miss_unique;
  logic ways_fresh;
  logic front_unique;
  logic back_unique;
  logic written_fresh;

  logic [CTX_WAY_W-1:0] read_way;
  logic [CTX_WAY_W-1:0] write_way;
  logic source_latest;

  assign read_way  = front_index[CTX_WAY_W-1:0];
  assign write_way = ram_addr[CTX_WAY_W-1:0];

  // Follow the tags of the front and back jobs
  always_ff @(posedge clk) begin
    if (lookup_commit) front_tag_q <= lookup_tag;
    if (merge_start) back_tag_q <= front_tag_q;
  end

  assign back_tag_watched = (back_tag_q == watch_tag);

  // Mark the merge buffer fresh when a merge of the watched tag completes, and stale otherwise
  // A completed merge of the watched tag makes every older copy stale, in the RAM and in the read
  // data alike. An abort mid-merge leaves the buffer torn.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merging_q    <= 1'b0;
      wbuf_fresh_q <= 1'b0;
      ram_fresh_q  <= '0;
      read_fresh_q <= '0;
    end else begin
      if (merge_done) begin
        merging_q    <= 1'b0;
        wbuf_fresh_q <= back_tag_watched;
      end else if (sched_all_abort && merging_q) begin
        merging_q    <= 1'b0;
        wbuf_fresh_q <= 1'b0;
      end else if (merge_start) begin
        merging_q <= 1'b1;
      end

      if (merge_done && back_tag_watched) begin
        ram_fresh_q  <= '0;
        read_fresh_q <= '0;
      end else begin
        for (int group = 0; group < GROUPS; group++) begin
          if (ram_write[group]) ram_fresh_q[write_way][group] <= wbuf_fresh_q;
        end
        if (read_issue) read_fresh_q <= ram_fresh_q[read_way];
      end
    end
  end

  // Record the tag of each way at its commit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      way_tag_q <= '0;
    end else if (lookup_commit) begin
      way_tag_q[lookup_index[CTX_WAY_W-1:0]] <= lookup_tag;
    end
  end

  // Collect the per-way conditions of the helper invariants
  assign front_watched = (front_tag_q == watch_tag);

  always_comb begin
    ways_unique  = 1'b1;
    miss_unique  = 1'b1;
    ways_fresh   = 1'b1;
    front_unique = 1'b1;
    back_unique  = 1'b1;
    for (int way = 0; way < CTX_WAYS; way++) begin
      way_in_flight[way] = (front_pinned && front_index == CTX_INDEX_W'(way)) ||
          (back_busy && back_index == CTX_INDEX_W'(way));
      if (valid[way] && way_tag_q[way] == lookup_tag) miss_unique = 1'b0;
      if (front_pinned && valid[way] && way_tag_q[way] == front_tag_q &&
          front_index != CTX_INDEX_W'(way))
        front_unique = 1'b0;
      if (back_busy && valid[way] && way_tag_q[way] == back_tag_q &&
          back_index != CTX_INDEX_W'(way) &&
          !(front_pinned && front_restart && front_index == CTX_INDEX_W'(way)))
        back_unique = 1'b0;
      if (valid[way] && way_tag_q[way] == watch_tag && !way_in_flight[way] && !(&ram_fresh_q[way]))
        ways_fresh = 1'b0;
      for (int other = way + 1; other < CTX_WAYS; other++) begin
        if (valid[way] && valid[other] && way_tag_q[way] == way_tag_q[other]) ways_unique = 1'b0;
      end
    end
  end

  // Compare the groups already written back with the merge buffer
  always_comb begin
    written_fresh = 1'b1;
    for (int group = 0; group < GROUPS; group++) begin
      logic group_written;
      group_written = back_writing && back_step > 5'(group_beat(group));
      if (group_written && ram_fresh_q[back_index[CTX_WAY_W-1:0]][group] != wbuf_fresh_q) begin
        written_fresh = 1'b0;
      end
    end
  end

  // Take the forwarded copy or every word read
  assign source_latest = back_forward ? wbuf_fresh_q : (&read_fresh_q);

  // Count each tag's merges in a row, up to the third job, and follow the count to the merge
  assign lookup_chain = lookup_restart ? 2'd1 :
      (tag_chain_q[lookup_tag] == JOB_THIRD) ? JOB_THIRD : tag_chain_q[lookup_tag] + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_chain_q <= '0;
    end else if (lookup_commit) begin
      tag_chain_q[lookup_tag] <= lookup_chain;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_commit) front_chain_q <= lookup_chain;
    if (merge_start) back_chain_q <= front_chain_q;
  end

  // Remember a wait on a pinned victim until the lookup commits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waited_q <= 1'b0;
    end else if (lookup_commit || sched_all_abort) begin
      waited_q <= 1'b0;
    end else if (lookup_waiting) begin
      waited_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_waiting) waited_index_q <= lookup_victim;
  end

  // Remember which pinned contexts an abort must drop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_front_q <= 1'b0;
      drop_back_q  <= 1'b0;
    end else begin
      drop_front_q <= sched_all_abort && front_pinned;
      drop_back_q  <= sched_all_abort && back_busy && !back_started;
    end
  end

  always_ff @(posedge clk) begin
    drop_front_index_q <= front_index;
    drop_back_index_q  <= back_index;
  end

  // Follow the pins an abort leaves, and the write-back it lets finish
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_front_q  <= 1'b0;
      abort_back_q   <= 1'b0;
      written_q      <= 1'b0;
      finishing_q    <= 1'b0;
      finish_count_q <= '0;
    end else begin
      abort_front_q <= sched_all_abort;
      abort_back_q  <= sched_all_abort && !back_started;
      written_q     <= written;
      if (sched_all_abort) begin
        finishing_q    <= back_started;
        finish_count_q <= '0;
      end else if (finishing_q) begin
        finishing_q    <= back_busy;
        finish_count_q <= finish_count_q + 1'b1;
      end
    end
  end

  // Keep every access in the one set the tags fold to
  a_read_in_set :
  assert property (@(posedge clk) !rst_n || !read_issue || front_index[CTX_INDEX_W-1:CTX_WAY_W] == '0);

  a_write_in_set :
  assert property (@(posedge clk) !rst_n || !(|ram_write) || ram_addr[CTX_INDEX_W-1:CTX_WAY_W] == '0);

  a_read_port_free :
  assert property (@(posedge clk) !rst_n || !(read_issue && |ram_write));

  // Merge the latest matrix of the tag, forwarded or read
  a_merge_reads_latest :
  assert property (@(posedge clk) !rst_n || !(context_use && back_merge && back_tag_watched) ||
      source_latest);

  // Never choose a pinned way as a victim, and reuse one only for its own tag
  a_pinned_not_victim :
  assert property (@(posedge clk) !rst_n ||
      !(lookup_commit && back_busy && lookup_index == back_index) || lookup_hit);

  a_pinned_same_tag :
  assert property (@(posedge clk) !rst_n ||
      !(lookup_commit && back_busy && lookup_index == back_index) || lookup_tag == back_tag_q);

  // Wait only on the pin of the job in write-back, and stop once it is written
  a_wait_on_pin :
  assert property (@(posedge clk) !rst_n || !lookup_waiting ||
      (back_busy && lookup_victim == back_index));

  a_wait_ends :
  assert property (@(posedge clk) !rst_n || !written_q || !lookup_waiting);

  // Release every pin after an abort, a started write-back within its beats
  a_abort_unpins_front :
  assert property (@(posedge clk) !rst_n || !abort_front_q || !front_pinned);

  a_abort_unpins_back :
  assert property (@(posedge clk) !rst_n || !abort_back_q || !back_busy);

  a_abort_finish_bound :
  assert property (@(posedge clk) !rst_n || !finishing_q || finish_count_q <= 5'(BEATS));

  // Invalidate the pinned contexts whose write-back had not started at an abort
  a_abort_drops_front :
  assert property (@(posedge clk) !rst_n || !drop_front_q || !valid[drop_front_index_q]);

  a_abort_drops_back :
  assert property (@(posedge clk) !rst_n || !drop_back_q || !valid[drop_back_index_q]);

  // Helper invariants of the merge ordering
  a_hit_own_way :
  assert property (@(posedge clk) !rst_n || !(lookup_commit && lookup_hit) ||
      way_tag_q[lookup_index[CTX_WAY_W-1:0]] == lookup_tag);

  a_miss_no_way :
  assert property (@(posedge clk) !rst_n || !(lookup_commit && !lookup_hit && !wrap_now) ||
      miss_unique);

  a_ways_unique :
  assert property (@(posedge clk) !rst_n || ways_unique);

  a_ways_fresh :
  assert property (@(posedge clk) !rst_n || ways_fresh);

  a_buffer_fresh :
  assert property (@(posedge clk) !rst_n || !wbuf_valid || wbuf_fresh_q == back_tag_watched);

  a_front_read_fresh :
  assert property (@(posedge clk) !rst_n || !(front_reading && !front_restart && front_watched) ||
      (&ram_fresh_q[read_way]) || (back_busy && back_index == front_index));

  a_front_wait_fresh :
  assert property (@(posedge clk) !rst_n || !(front_waiting && !front_restart && front_watched) ||
      (&read_fresh_q) || (back_busy && back_index == front_index) ||
      (wbuf_valid && back_index == front_index));

  a_forward_same_tag :
  assert property (@(posedge clk) !rst_n ||
      !((front_reading || front_waiting) && !front_restart && front_index == back_index &&
        (wbuf_valid || back_busy)) || front_tag_q == back_tag_q);

  a_front_unique :
  assert property (@(posedge clk) !rst_n || front_unique);

  a_back_unique :
  assert property (@(posedge clk) !rst_n || back_unique);

  a_front_back_same_way :
  assert property (@(posedge clk) !rst_n ||
      !(front_pinned && !front_restart && back_busy && front_tag_q == back_tag_q) ||
      front_index == back_index);

  a_front_way_tag :
  assert property (@(posedge clk) !rst_n || !front_pinned ||
      way_tag_q[front_index[CTX_WAY_W-1:0]] == front_tag_q);

  a_back_way_tag :
  assert property (@(posedge clk) !rst_n || !(wbuf_valid || back_busy) ||
      (front_pinned && front_restart && front_index == back_index) || !valid[back_index] ||
      way_tag_q[back_index[CTX_WAY_W-1:0]] == back_tag_q);

  a_held_while_issuing :
  assert property (@(posedge clk) !rst_n || !back_issuing || front_held);

  a_merging_state :
  assert property (@(posedge clk) !rst_n || merging_q == back_merging);

  a_buffer_valid_after_merge :
  assert property (@(posedge clk) !rst_n || (!back_finishing || wbuf_valid) &&
      (!back_merging || !wbuf_valid));

  a_writeback_fresh :
  assert property (@(posedge clk) !rst_n || written_fresh);

  a_read_after_issue :
  assert property (@(posedge clk) !rst_n || !(read_issue && back_issuing));

  a_back_source_fresh :
  assert property (@(posedge clk) !rst_n || !(back_issuing && back_merge && back_tag_watched) ||
      source_latest);

  // Reach the second and third job of a tag at merge
  c_second_merge :
  cover property (@(posedge clk) rst_n && context_use && back_merge && back_chain_q == 2'd2);

  c_third_merge :
  cover property (@(posedge clk) rst_n && context_use && back_merge && back_chain_q == JOB_THIRD);

  // Reach forwarding and a merge from the RAM
  c_forward :
  cover property (@(posedge clk) rst_n && context_use && back_merge && back_forward);

  c_read :
  cover property (@(posedge clk) rst_n && context_use && back_merge && !back_forward);

  // Reach a lookup that waits on a pinned victim, and its eviction of that context
  c_wait :
  cover property (@(posedge clk) rst_n && lookup_waiting);

  c_evict_in_flight :
  cover property (@(posedge clk) rst_n && lookup_commit && !lookup_hit && waited_q &&
      lookup_index == waited_index_q && valid[lookup_index]);

endmodule
