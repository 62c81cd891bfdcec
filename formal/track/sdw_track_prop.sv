// Track unit stream, store and latency properties

module sdw_track_prop
  import sdw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                  sched_all_abort,
    input logic                                  search_track_valid,
    input logic                                  track_search_ready,
    input sdw_result_t                           search_track_result,
    input sdw_track_job_t    [       N_JOBS-1:0] sched_track_job,
    input logic                                  track_wr_valid,
    input logic                                  wr_track_ready,
    input sdw_track_result_t                     track_wr_result,

    input logic                                  in_valid,
    input sdw_result_t                           in_result,
    input logic                                  enter,
    input logic                                  enter_update,
    input logic                                  leave,
    input logic                                  work_valid,
    input logic                                  work_update,
    input sdw_result_t                           work_result,
    input logic                                  store_read,
    input logic                                  store_write,
    input logic              [TRACK_INDEX_W-1:0] store_index,
    input logic              [              4:0] filter_state
);

  localparam int unsigned UPDATE_CYCLES_MAX = 400;
  localparam int unsigned PASS_CYCLES_MAX = 4;
  localparam int unsigned LATENCY_W = $clog2(UPDATE_CYCLES_MAX + 2);
  localparam int unsigned HELD_MAX = 3;
  localparam int unsigned QUEUE_W = 2;
  localparam logic [4:0] T_IDLE = 5'd0;
  localparam logic [4:0] T_READ = 5'd1;
  localparam logic [4:0] T_DONE = 5'd30;

  typedef struct packed {
    logic        update;
    sdw_result_t result;
  } entry_t;

  logic take;
  logic give;

  assign take = search_track_valid && track_search_ready && !sched_all_abort;
  assign give = track_wr_valid && wr_track_ready && !sched_all_abort;

  // Queue every result taken since the last abort
  entry_t queue_q[4];
  logic [QUEUE_W-1:0] head_q;
  logic [QUEUE_W-1:0] tail_q;
  logic [QUEUE_W-1:0] work_ptr_q;
  logic [QUEUE_W:0] held_q;
  entry_t head;
  logic entry_update;

  assign head = queue_q[head_q];
  assign entry_update = sched_track_job[queue_q[work_ptr_q].result.tag.slot].param.enable &&
      (queue_q[work_ptr_q].result.n_src != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q     <= '0;
      tail_q     <= '0;
      work_ptr_q <= '0;
      held_q     <= '0;
    end else if (sched_all_abort) begin
      head_q     <= '0;
      tail_q     <= '0;
      work_ptr_q <= '0;
      held_q     <= '0;
    end else begin
      if (take) begin
        tail_q <= tail_q + 1'b1;
      end
      if (enter) begin
        work_ptr_q <= work_ptr_q + 1'b1;
      end
      if (give) begin
        head_q <= head_q + 1'b1;
      end
      held_q <= held_q + (QUEUE_W + 1)'(take) - (QUEUE_W + 1)'(give);
    end
  end

  // Mark the path of each result as the job fields choose it when it enters work
  // The job table is free here, so the path is taken from the table at entry, where the unit reads
  // it, rather than at the handshake.
  always_ff @(posedge clk) begin
    if (take) begin
      queue_q[tail_q].result <= search_track_result;
    end
    if (enter) begin
      queue_q[work_ptr_q].update <= entry_update;
    end
  end

  // Pair each read with its write
  logic rmw_busy_q;
  logic abort_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q <= 1'b0;
    end else begin
      abort_q <= sched_all_abort;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rmw_busy_q <= 1'b0;
    end else if (sched_all_abort || store_write) begin
      rmw_busy_q <= 1'b0;
    end else if (store_read) begin
      rmw_busy_q <= 1'b1;
    end
  end

  // Note the context slot of the record entering work
  logic [TRACK_INDEX_W-1:0] slot_index_q;
  logic [TRACK_INDEX_W-1:0] read_index_q;

  always_ff @(posedge clk) begin
    if (enter) begin
      slot_index_q <= sched_track_job[in_result.tag.slot].index;
    end
    if (store_read) begin
      read_index_q <= store_index;
    end
  end

  // Count the cycles with wr ready since a record entered work
  logic [LATENCY_W-1:0] work_age_q;
  logic [LATENCY_W-1:0] out_age_q;
  logic [LATENCY_W-1:0] work_age_next;
  logic                 work_update_q;
  logic                 out_update_q;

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

  // Give one output per input, in order and unchanged
  a_held_bound :
  assert property (@(posedge clk) !rst_n || held_q <= (QUEUE_W + 1)'(HELD_MAX));

  a_output_taken :
  assert property (@(posedge clk) !rst_n || !track_wr_valid || held_q != '0);

  a_output_order :
  assert property (@(posedge clk) !rst_n || !track_wr_valid || track_wr_result.result == head.result);

  a_output_pass :
  assert property (@(posedge clk) !rst_n || !track_wr_valid || head.update ||
      track_wr_result.fields == '0);

  a_quiet_after_abort :
  assert property (@(posedge clk) !rst_n || !abort_q || !track_wr_valid);

  // Keep one read-modify-write in flight, each write after its own read
  a_one_rmw :
  assert property (@(posedge clk) !rst_n || !store_read || !rmw_busy_q);

  a_write_after_read :
  assert property (@(posedge clk) !rst_n || !store_write || rmw_busy_q);

  a_no_write_on_abort :
  assert property (@(posedge clk) !rst_n || !(store_write && sched_all_abort));

  a_read_write_apart :
  assert property (@(posedge clk) !rst_n || !(store_read && store_write));

  // Address the context slot of the record in work
  a_store_address :
  assert property (@(posedge clk) !rst_n || !(store_read || store_write) ||
      (work_valid && work_update && store_index == slot_index_q));

  a_write_read_slot :
  assert property (@(posedge clk) !rst_n || !store_write || store_index == read_index_q);

  // Meet the latency limits while wr is ready
  a_update_limit :
  assert property (@(posedge clk) !rst_n || !(work_valid && work_update_q) ||
      work_age_q <= LATENCY_W'(UPDATE_CYCLES_MAX));

  a_update_leave :
  assert property (@(posedge clk) !rst_n || !(give && out_update_q) ||
      out_age_q <= LATENCY_W'(UPDATE_CYCLES_MAX));

  a_pass_leave :
  assert property (@(posedge clk) !rst_n || !(give && !out_update_q) ||
      out_age_q <= LATENCY_W'(PASS_CYCLES_MAX));

  // Reach both paths out, an abort during a read-modify-write and a held output
  c_update_leave :
  cover property (@(posedge clk) rst_n && give && head.update);

  c_pass_leave :
  cover property (@(posedge clk) rst_n && give && !head.update);

  c_abort_in_work :
  cover property (@(posedge clk) rst_n && sched_all_abort && work_valid && rmw_busy_q);

  c_output_held :
  cover property (@(posedge clk) rst_n && track_wr_valid && !wr_track_ready);

endmodule
