// Context store ordering properties

module sdw_ctx_prop
  import sdw_pkg::*;
#(
    parameter int unsigned TAG_ID_W = 3,
    parameter int unsigned STAMP_W  = 4
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         sched_all_abort,
    input logic                         lookup_commit,
    input logic                         lookup_hit,
    input logic                         lookup_waiting,
    input logic [      CTX_INDEX_W-1:0] lookup_victim,
    input logic [      CTX_INDEX_W-1:0] lookup_index,
    input logic [         TAG_ID_W-1:0] lookup_tag,
    input logic                         front_pinned,
    input logic [      CTX_INDEX_W-1:0] front_index,
    input logic                         read_issue,
    input logic                         merge_start,
    input logic                         back_busy,
    input logic                         back_started,
    input logic [      CTX_INDEX_W-1:0] back_index,
    input logic                         back_merge,
    input logic                         back_forward,
    input logic                         context_use,
    input logic                         merge_done,
    input logic                         written,
    input logic [       CTX_GROUPS-1:0] ram_write,
    input logic [      CTX_INDEX_W-1:0] ram_addr,
    input logic [CTX_SETS*CTX_WAYS-1:0] valid
);

  localparam logic [STAMP_W-1:0] STAMP_NONE = '0;
  localparam logic [STAMP_W-1:0] STAMP_TORN = '1;
  localparam int unsigned N_TAGS = 1 << TAG_ID_W;

  // Shadow stamps: a job's stamp stands for the matrix its merge produces
  logic [STAMP_W-1:0] next_stamp_q;
  logic [N_TAGS-1:0][STAMP_W-1:0] tag_latest_q;
  logic [STAMP_W-1:0] front_stamp_q;
  logic [STAMP_W-1:0] front_expect_q;
  logic [TAG_ID_W-1:0] front_tag_q;
  logic [STAMP_W-1:0] back_stamp_q;
  logic [STAMP_W-1:0] back_expect_q;
  logic [TAG_ID_W-1:0] back_tag_q;
  logic [STAMP_W-1:0] wbuf_stamp_q;
  logic merging_q;
  logic [CTX_WAYS-1:0][CTX_GROUPS-1:0][STAMP_W-1:0] ram_stamp_q;
  logic [CTX_GROUPS-1:0][STAMP_W-1:0] read_stamp_q;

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

  logic [CTX_WAY_W-1:0] read_way;
  logic [CTX_WAY_W-1:0] write_way;
  logic read_latest;
  logic source_latest;

  assign read_way  = front_index[CTX_WAY_W-1:0];
  assign write_way = ram_addr[CTX_WAY_W-1:0];

  // Number the lookups and remember the latest per tag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_stamp_q <= STAMP_W'(1);
      tag_latest_q <= '0;
    end else if (lookup_commit) begin
      next_stamp_q             <= next_stamp_q + 1'b1;
      tag_latest_q[lookup_tag] <= next_stamp_q;
    end
  end

  // Follow the front and back jobs
  always_ff @(posedge clk) begin
    if (lookup_commit) begin
      front_stamp_q  <= next_stamp_q;
      front_expect_q <= tag_latest_q[lookup_tag];
      front_tag_q    <= lookup_tag;
    end
    if (merge_start) begin
      back_stamp_q  <= front_stamp_q;
      back_expect_q <= front_expect_q;
      back_tag_q    <= front_tag_q;
    end
  end

  // Stamp the merge buffer when a merge completes, and mark it torn by an abort mid-merge
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merging_q    <= 1'b0;
      wbuf_stamp_q <= STAMP_NONE;
    end else if (merge_done) begin
      merging_q    <= 1'b0;
      wbuf_stamp_q <= back_stamp_q;
    end else if (sched_all_abort && merging_q) begin
      merging_q    <= 1'b0;
      wbuf_stamp_q <= STAMP_TORN;
    end else if (merge_start) begin
      merging_q <= 1'b1;
    end
  end

  // Stamp the matrix words written and the words read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_stamp_q  <= '0;
      read_stamp_q <= '0;
    end else begin
      for (int group = 0; group < CTX_GROUPS; group++) begin
        if (ram_write[group]) ram_stamp_q[write_way][group] <= wbuf_stamp_q;
      end
      if (read_issue) read_stamp_q <= ram_stamp_q[read_way];
    end
  end

  // Compare the context a merge takes with the tag's previous lookup
  always_comb begin
    read_latest = 1'b1;
    for (int group = 0; group < CTX_GROUPS; group++) begin
      if (read_stamp_q[group] != back_expect_q) read_latest = 1'b0;
    end
    source_latest = (back_expect_q != STAMP_NONE) &&
        (back_forward ? (wbuf_stamp_q == back_expect_q) : read_latest);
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
  assert property (@(posedge clk) !rst_n || !(context_use && back_merge) || source_latest);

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

  // Release every pin after an abort, a started write-back within its 17 beats
  a_abort_unpins_front :
  assert property (@(posedge clk) !rst_n || !abort_front_q || !front_pinned);

  a_abort_unpins_back :
  assert property (@(posedge clk) !rst_n || !abort_back_q || !back_busy);

  a_abort_finish_bound :
  assert property (@(posedge clk) !rst_n || !finishing_q || finish_count_q <= 5'(MAT_BEATS));

  // Invalidate the pinned contexts whose write-back had not started at an abort
  a_abort_drops_front :
  assert property (@(posedge clk) !rst_n || !drop_front_q || !valid[drop_front_index_q]);

  a_abort_drops_back :
  assert property (@(posedge clk) !rst_n || !drop_back_q || !valid[drop_back_index_q]);

  // Reach forwarding and a merge from the RAM
  c_forward :
  cover property (@(posedge clk) rst_n && context_use && back_merge && back_forward);

  c_read :
  cover property (@(posedge clk) rst_n && context_use && back_merge && !back_forward);

  // Reach a lookup that waits on a pinned victim
  c_wait :
  cover property (@(posedge clk) rst_n && lookup_waiting);

endmodule
