// Track unit checker

module sdw_track_chk
  import sdw_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  sched_all_abort,
    input logic                                  search_track_valid,
    input logic                                  track_search_ready,
    input sdw_result_t                           search_track_result,
    input sdw_job_desc_t     [       N_JOBS-1:0] sched_all_desc,
    input sdw_track_job_t    [       N_JOBS-1:0] sched_track_job,
    input logic                                  track_wr_valid,
    input logic                                  wr_track_ready,
    input sdw_track_result_t                     track_wr_result,
    input logic                                  enter,
    input logic                                  enter_update,
    input logic                                  leave,
    input logic                                  work_valid,
    input logic              [        JOB_W-1:0] work_slot,
    input logic                                  store_read,
    input logic                                  store_write,
    input logic              [TRACK_INDEX_W-1:0] store_index,
    input sdw_track_word_t                       store_read_word,
    input logic                                  store_read_valid,
    input sdw_track_word_t                       store_write_word,
    input sdw_track_fields_t                     write_fields
);

  localparam int unsigned UPDATE_CYCLES_MAX = 400;
  localparam int unsigned PASS_CYCLES_MAX = 4;
  localparam int unsigned LATENCY_W = $clog2(UPDATE_CYCLES_MAX + 2);
  localparam int unsigned HELD_MAX = 3;
  localparam int unsigned QUEUE_W = 2;

  typedef struct packed {
    logic        update;
    sdw_result_t result;
  } entry_t;

  logic take;
  logic give;

  // Check both streams
  sdw_stream_chk #(
      .W($bits(sdw_result_t))
  ) u_in_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .abort  (sched_all_abort),
      .valid  (search_track_valid),
      .ready  (track_search_ready),
      .payload(search_track_result)
  );

  sdw_stream_chk #(
      .W($bits(sdw_track_result_t))
  ) u_out_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .abort  (sched_all_abort),
      .valid  (track_wr_valid),
      .ready  (wr_track_ready),
      .payload(track_wr_result)
  );

  assign take = search_track_valid && track_search_ready && !sched_all_abort;
  assign give = track_wr_valid && wr_track_ready && !sched_all_abort;

  // Start checking reset only after one edge in reset, because simulation
  // begins with random flops and a reset that may already be low
  logic in_reset_q = 1'b0;

  always @(posedge clk) in_reset_q <= !rst_n;

  a_no_accept_in_reset :
  assert property (@(posedge clk) !rst_n && in_reset_q |-> !track_search_ready)
  else $error("input ready while in reset");

  // Queue every result taken, with the path its job fields choose
  entry_t queue_q[4];
  logic [QUEUE_W-1:0] head_q;
  logic [QUEUE_W-1:0] tail_q;
  logic [QUEUE_W:0] held_q;
  entry_t head;
  logic take_update;

  assign head = queue_q[head_q];
  assign take_update = sched_track_job[search_track_result.tag.slot].param.enable &&
      (search_track_result.n_src != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
      tail_q <= '0;
      held_q <= '0;
    end else if (sched_all_abort) begin
      head_q <= '0;
      tail_q <= '0;
      held_q <= '0;
    end else begin
      if (take) begin
        queue_q[tail_q] <= '{update: take_update, result: search_track_result};
        tail_q <= tail_q + 1'b1;
      end
      if (give) begin
        head_q <= head_q + 1'b1;
      end
      held_q <= held_q + (QUEUE_W + 1)'(take) - (QUEUE_W + 1)'(give);
    end
  end

  // Give one output per input, in order, unchanged, with the fields of its path
  a_held_bound :
  assert property (@(posedge clk) disable iff (!rst_n) held_q <= (QUEUE_W + 1)'(HELD_MAX))
  else $error("more results held than the input buffer, work and output register");

  a_output_taken :
  assert property (@(posedge clk) disable iff (!rst_n) track_wr_valid |-> held_q != '0)
  else $error("output without a result taken since the last abort");

  a_output_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_wr_valid |-> track_wr_result.result == head.result)
  else $error("output result differs from the oldest result taken");

  a_output_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_wr_valid && !head.update |-> track_wr_result.fields == '0)
  else $error("result off the update path left with nonzero track fields");

  a_output_update :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_wr_valid && head.update |-> track_wr_result.fields.state != TRACK_NONE)
  else $error("result on the update path left without a track state");

  a_quiet_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n) sched_all_abort |=> !track_wr_valid)
  else $error("output after an abort");

  // Keep one read-modify-write in flight, each write after its own read
  logic rmw_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rmw_busy_q <= 1'b0;
    end else if (sched_all_abort || store_write) begin
      rmw_busy_q <= 1'b0;
    end else if (store_read) begin
      rmw_busy_q <= 1'b1;
    end
  end

  a_one_rmw :
  assert property (@(posedge clk) disable iff (!rst_n) store_read |-> !rmw_busy_q)
  else $error("track read while another record's write is pending");

  a_write_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) store_write |-> rmw_busy_q)
  else $error("track write without a read of the same record since the last abort");

  a_no_write_on_abort :
  assert property (@(posedge clk) disable iff (!rst_n) !(store_write && sched_all_abort))
  else $error("track write in an abort cycle");

  a_read_write_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(store_read && store_write))
  else $error("track read and write in one cycle");

  // Address the job's context slot
  a_store_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      (store_read || store_write) |->
          work_valid && (store_index == sched_track_job[work_slot].index) &&
          (32'(store_index) < N_TRACKS))
  else $error("track address differs from the job's context slot");

  // Start a track only under the ownership rule
  sdw_track_word_t old_word_q;
  logic old_valid_q;
  logic read_pending_q;
  sdw_job_desc_t work_desc;
  sdw_track_param_t work_param;
  logic [TS_W-1:0] dt;
  logic owned;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending_q <= 1'b0;
    end else begin
      read_pending_q <= store_read;
    end
  end

  always_ff @(posedge clk) begin
    if (read_pending_q) begin
      old_word_q  <= store_read_word;
      old_valid_q <= store_read_valid;
    end
  end

  assign work_desc = sched_all_desc[work_slot];
  assign work_param = sched_track_job[work_slot].param;
  assign dt = work_desc.hdr.timestamp - old_word_q.stamp;
  assign owned = old_valid_q && (old_word_q.dev_addr == work_desc.hdr.dev_addr) &&
      (old_word_q.epoch == work_desc.epoch) && (dt <= work_param.timeout);

  a_write_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      store_write |-> (store_write_word.dev_addr == work_desc.hdr.dev_addr) &&
          (store_write_word.epoch == work_desc.epoch) &&
          (store_write_word.stamp == work_desc.hdr.timestamp))
  else $error("track written without the job's address, epoch and timestamp");

  a_new_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      store_write && write_fields.state == TRACK_NEW |->
          !owned || (old_word_q.misses >= work_param.misses))
  else $error("track restarted although its owner matched and misses were left");

  a_new_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      store_write && write_fields.state == TRACK_NEW |->
          store_write_word.rate == '0 && store_write_word.updates == '0 &&
          store_write_word.misses == '0 && write_fields.residual == '0 &&
          write_fields.peak == '0)
  else $error("new track not started from zero rate and counts");

  a_kept_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      store_write && (write_fields.state == TRACK_UPDATED ||
                      write_fields.state == TRACK_COASTED) |-> owned)
  else $error("track updated or coasted for another owner");

  a_coast_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      store_write && write_fields.state == TRACK_COASTED |->
          old_word_q.misses < work_param.misses &&
          store_write_word.misses == old_word_q.misses + 1'b1 &&
          store_write_word.updates == old_word_q.updates &&
          store_write_word.rate == old_word_q.rate &&
          (write_fields.residual > work_param.gate || write_fields.residual == '1) &&
          write_fields.peak == '0)
  else $error("coasted track with wrong counts, rate or residual");

  a_update_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      store_write && write_fields.state == TRACK_UPDATED |->
          store_write_word.misses == '0 && write_fields.residual <= work_param.gate &&
          store_write_word.updates ==
              old_word_q.updates + TRACK_UPDATES_W'(old_word_q.updates != '1))
  else $error("updated track with wrong counts or a residual past the gate");

  a_write_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      store_write |-> write_fields.state != TRACK_NONE &&
          write_fields.updates == store_write_word.updates)
  else $error("track fields differ from the word written");

  // Meet the latency limits while wr is ready
  logic [LATENCY_W-1:0] work_age_q;
  logic [LATENCY_W-1:0] out_age_q;
  logic work_update_q;
  logic out_update_q;
  logic [LATENCY_W-1:0] work_age_next;

  assign work_age_next = work_age_q + LATENCY_W'(wr_track_ready && work_age_q != '1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      work_age_q    <= '0;
      out_age_q     <= '0;
      work_update_q <= 1'b0;
      out_update_q  <= 1'b0;
    end else begin
      work_age_q <= work_age_next;
      out_age_q  <= out_age_q + LATENCY_W'(wr_track_ready && out_age_q != '1);
      if (leave) begin
        out_age_q    <= work_age_next;
        out_update_q <= work_update_q;
      end
      if (enter) begin
        work_age_q    <= LATENCY_W'(wr_track_ready);
        work_update_q <= enter_update;
      end
    end
  end

  a_update_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      work_valid && work_update_q |-> work_age_q <= LATENCY_W'(UPDATE_CYCLES_MAX))
  else $error("record on the update path in work for more than 400 cycles");

  a_update_leave :
  assert property (@(posedge clk) disable iff (!rst_n)
      give && out_update_q |-> out_age_q <= LATENCY_W'(UPDATE_CYCLES_MAX))
  else $error("record on the update path left more than 400 cycles after it entered work");

  a_pass_leave :
  assert property (@(posedge clk) disable iff (!rst_n)
      give && !out_update_q |-> out_age_q <= LATENCY_W'(PASS_CYCLES_MAX))
  else $error("record off the update path left more than 4 cycles after it entered work");

  // Output backpressure
  c_track_out_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) track_wr_valid && !wr_track_ready);

endmodule

bind sdw_track sdw_track_chk u_sdw_track_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .sched_all_abort    (sched_all_abort),
    .search_track_valid (search_track_valid),
    .track_search_ready (track_search_ready),
    .search_track_result(search_track_result),
    .sched_all_desc     (sched_all_desc),
    .sched_track_job    (sched_track_job),
    .track_wr_valid     (track_wr_valid),
    .wr_track_ready     (wr_track_ready),
    .track_wr_result    (track_wr_result),
    .enter              (enter),
    .enter_update       (enter_update),
    .leave              (leave),
    .work_valid         (work_valid_q),
    .work_slot          (work_result_q.tag.slot),
    .store_read         (store_read),
    .store_write        (store_write),
    .store_index        (work_index_q),
    .store_read_word    (store_read_word),
    .store_read_valid   (store_read_valid),
    .store_write_word   (store_write_word),
    .write_fields       (filter_fields)
);
