// Track unit stream, store and latency properties

module sdw_track_prop
  import sdw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                           sched_all_abort,
    input logic                           search_track_valid,
    input logic                           track_search_ready,
    input sdw_result_t                    search_track_result,
    input sdw_track_job_t    [N_JOBS-1:0] sched_track_job,
    input logic                           track_wr_valid,
    input logic                           wr_track_ready,
    input sdw_track_result_t              track_wr_result,

    input logic                                  in_valid,
    input sdw_result_t                           in_result,
    input logic                                  enter,
    input logic                                  enter_update,
    input logic                                  leave,
    input logic                                  work_valid,
    input logic                                  work_update,
    input sdw_result_t                           work_result,
    input logic                                  out_valid,
    input sdw_track_result_t                     out_result,
    input logic                                  store_read,
    input logic                                  store_write,
    input logic              [TRACK_INDEX_W-1:0] store_index,
    input logic              [              4:0] filter_state,
    input logic              [        SRC_W-1:0] filter_peak,
    input logic              [              1:0] filter_axis,
    input logic                                  cordic_running,
    input logic              [              3:0] cordic_iter,
    input logic                                  cordic_done,
    input logic              [              2:0] mul_state,
    input logic                                  mul_done
);

  localparam int unsigned UPDATE_CYCLES_MAX = 400;
  localparam int unsigned PASS_CYCLES_MAX = 4;
  localparam int unsigned LATENCY_W = $clog2(UPDATE_CYCLES_MAX + 2);
  localparam int unsigned HELD_MAX = 3;
  localparam int unsigned QUEUE_W = 2;
  localparam int unsigned PASS_WORK_MAX = 1;
  localparam int unsigned DONE_BOUND = 231;
  localparam int unsigned PASS_OUT_MAX = 2;

  // Filter states
  localparam logic [4:0] T_IDLE = 5'd0;
  localparam logic [4:0] T_READ = 5'd1;
  localparam logic [4:0] T_OWNER = 5'd2;
  localparam logic [4:0] T_DECIDE = 5'd3;
  localparam logic [4:0] T_ELEV = 5'd4;
  localparam logic [4:0] T_ELEV_WAIT = 5'd5;
  localparam logic [4:0] T_AZIM = 5'd6;
  localparam logic [4:0] T_AZIM_WAIT = 5'd7;
  localparam logic [4:0] T_PREDICT = 5'd8;
  localparam logic [4:0] T_PREDICT_WAIT = 5'd9;
  localparam logic [4:0] T_DIFF = 5'd10;
  localparam logic [4:0] T_ABS = 5'd11;
  localparam logic [4:0] T_SUM = 5'd12;
  localparam logic [4:0] T_GATE = 5'd13;
  localparam logic [4:0] T_NEW = 5'd14;
  localparam logic [4:0] T_RESIDUAL = 5'd15;
  localparam logic [4:0] T_ALPHA = 5'd16;
  localparam logic [4:0] T_ALPHA_WAIT = 5'd17;
  localparam logic [4:0] T_SEED = 5'd18;
  localparam logic [4:0] T_SEED_WAIT = 5'd19;
  localparam logic [4:0] T_NEWTON = 5'd20;
  localparam logic [4:0] T_NEWTON_WAIT = 5'd21;
  localparam logic [4:0] T_GAIN = 5'd22;
  localparam logic [4:0] T_GAIN_WAIT = 5'd23;
  localparam logic [4:0] T_RATE = 5'd24;
  localparam logic [4:0] T_RATE_WAIT = 5'd25;
  localparam logic [4:0] T_VEC_AZ = 5'd26;
  localparam logic [4:0] T_VEC_AZ_WAIT = 5'd27;
  localparam logic [4:0] T_VEC_EL = 5'd28;
  localparam logic [4:0] T_VEC_EL_WAIT = 5'd29;
  localparam logic [4:0] T_DONE = 5'd30;

  // Multiplier states
  localparam logic [2:0] M_IDLE = 3'd0;
  localparam logic [2:0] M_SHIFT = 3'd4;

  // Cycles of one CORDIC pass and one product, start state included
  localparam int unsigned CORDIC_CYCLES = TRACK_CORDIC_ITERS + 2;
  localparam int unsigned MUL_CYCLES = 6;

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

  // Note the abort of the last cycle
  logic abort_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q <= 1'b0;
    end else begin
      abort_q <= sched_all_abort;
    end
  end

  // Pair each read with its write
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

  // Note the context slot of the record entering work
  logic [TRACK_INDEX_W-1:0] slot_index_q;
  logic [TRACK_INDEX_W-1:0] read_index_q;

  always_ff @(posedge clk) begin
    if (enter) begin
      slot_index_q <= sched_track_job[queue_q[work_ptr_q].result.tag.slot].index;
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

  // Helper invariants of the induction

  // Bound the age of an update record by the filter state it has reached
  // Each bound is the most cycles the longest path takes to that state, with every peak of a
  // record of three and the rate updated, so a state's bound is at least its predecessor's plus one.
  logic [LATENCY_W-1:0] cordic_step;
  logic [LATENCY_W-1:0] mul_step;
  logic [LATENCY_W-1:0] peak_cycles;
  logic [LATENCY_W-1:0] axis_cycles;
  logic [LATENCY_W-1:0] work_bound;

  assign cordic_step = cordic_running ? LATENCY_W'(cordic_iter) : LATENCY_W'(TRACK_CORDIC_ITERS);
  assign mul_step = mul_done ? LATENCY_W'(MUL_CYCLES - 2) : LATENCY_W'(mul_state) - 1'b1;
  assign peak_cycles = LATENCY_W'(2 * CORDIC_CYCLES) * LATENCY_W'(filter_peak);
  assign axis_cycles = LATENCY_W'(MUL_CYCLES) * LATENCY_W'(filter_axis);

  always_comb begin
    unique case (filter_state)
      T_READ:         work_bound = LATENCY_W'(1);
      T_OWNER:        work_bound = LATENCY_W'(2);
      T_DECIDE:       work_bound = LATENCY_W'(3);
      T_ELEV:         work_bound = LATENCY_W'(4) + peak_cycles;
      T_ELEV_WAIT:    work_bound = LATENCY_W'(5) + peak_cycles + cordic_step;
      T_AZIM:         work_bound = LATENCY_W'(22) + peak_cycles;
      T_AZIM_WAIT:    work_bound = LATENCY_W'(23) + peak_cycles + cordic_step;
      T_PREDICT:      work_bound = LATENCY_W'(112) + axis_cycles;
      T_PREDICT_WAIT: work_bound = LATENCY_W'(113) + axis_cycles + mul_step;
      T_DIFF:         work_bound = LATENCY_W'(130) + LATENCY_W'(3) * LATENCY_W'(filter_peak);
      T_ABS:          work_bound = LATENCY_W'(131) + LATENCY_W'(3) * LATENCY_W'(filter_peak);
      T_SUM:          work_bound = LATENCY_W'(132) + LATENCY_W'(3) * LATENCY_W'(filter_peak);
      T_GATE:         work_bound = LATENCY_W'(139);
      T_NEW:          work_bound = LATENCY_W'(140);
      T_RESIDUAL:     work_bound = LATENCY_W'(140);
      T_ALPHA:        work_bound = LATENCY_W'(141) + axis_cycles;
      T_ALPHA_WAIT:   work_bound = LATENCY_W'(142) + axis_cycles + mul_step;
      T_SEED:         work_bound = LATENCY_W'(159);
      T_SEED_WAIT:    work_bound = LATENCY_W'(160) + mul_step;
      T_NEWTON:       work_bound = LATENCY_W'(165);
      T_NEWTON_WAIT:  work_bound = LATENCY_W'(166) + mul_step;
      T_GAIN:         work_bound = LATENCY_W'(171);
      T_GAIN_WAIT:    work_bound = LATENCY_W'(172) + mul_step;
      T_RATE:         work_bound = LATENCY_W'(177) + axis_cycles;
      T_RATE_WAIT:    work_bound = LATENCY_W'(178) + axis_cycles + mul_step;
      T_VEC_AZ:       work_bound = LATENCY_W'(195);
      T_VEC_AZ_WAIT:  work_bound = LATENCY_W'(196) + cordic_step;
      T_VEC_EL:       work_bound = LATENCY_W'(213);
      T_VEC_EL_WAIT:  work_bound = LATENCY_W'(214) + cordic_step;
      T_DONE:         work_bound = LATENCY_W'(DONE_BOUND);
      default:        work_bound = '0;
    endcase
  end

  // Group the filter states by the engine they wait on
  logic filter_busy;
  logic cordic_wait;
  logic mul_wait;
  logic peak_loop;
  logic axis_loop;
  logic mul_beside_cordic;
  logic [2:0] mul_expected;

  assign filter_busy = filter_state != T_IDLE;
  assign cordic_wait = filter_state inside {T_ELEV_WAIT, T_AZIM_WAIT, T_VEC_AZ_WAIT, T_VEC_EL_WAIT};
  assign mul_wait = filter_state inside {T_PREDICT_WAIT, T_ALPHA_WAIT, T_SEED_WAIT, T_NEWTON_WAIT,
                                         T_GAIN_WAIT, T_RATE_WAIT};
  assign peak_loop = filter_state inside {T_ELEV, T_ELEV_WAIT, T_AZIM, T_AZIM_WAIT, T_DIFF, T_ABS,
                                          T_SUM};
  assign axis_loop = filter_state inside {T_PREDICT, T_PREDICT_WAIT, T_ALPHA, T_ALPHA_WAIT, T_RATE,
                                          T_RATE_WAIT};
  assign mul_beside_cordic = filter_state inside {T_AZIM_WAIT, T_VEC_AZ_WAIT};
  assign mul_expected = (cordic_iter < 4'd4) ? 3'(cordic_iter) + 3'd1 : M_IDLE;

  // Tie the queue to the input buffer, the record in work and the output register
  logic [QUEUE_W-1:0] work_pos;
  logic [QUEUE_W-1:0] in_pos;

  entry_t work_entry;
  entry_t in_entry;

  assign work_pos = head_q + QUEUE_W'(out_valid);
  assign in_pos = work_pos + QUEUE_W'(work_valid);
  assign work_entry = queue_q[work_pos];
  assign in_entry = queue_q[in_pos];

  h_held_count :
  assert property (@(posedge clk) !rst_n ||
      held_q == (QUEUE_W + 1)'(in_valid) + (QUEUE_W + 1)'(work_valid) + (QUEUE_W + 1)'(out_valid));

  h_tail :
  assert property (@(posedge clk) !rst_n || tail_q == head_q + QUEUE_W'(held_q));

  h_work_ptr :
  assert property (@(posedge clk) !rst_n || work_ptr_q == in_pos);

  h_out_entry :
  assert property (@(posedge clk) !rst_n || !out_valid || (out_result.result == head.result &&
      (head.update || out_result.fields == '0)));

  h_work_entry :
  assert property (@(posedge clk) !rst_n || !work_valid ||
      (work_entry.result == work_result && work_entry.update == work_update));

  h_in_entry :
  assert property (@(posedge clk) !rst_n || !in_valid || in_entry.result == in_result);

  // Tie the filter to the record in work
  h_filter_busy :
  assert property (@(posedge clk) !rst_n || filter_busy == (work_valid && work_update));

  h_work_path :
  assert property (@(posedge clk) !rst_n || !work_valid || work_update_q == work_update);

  h_filter_sources :
  assert property (@(posedge clk) !rst_n || !filter_busy || work_result.n_src != '0);

  h_state_legal :
  assert property (@(posedge clk) !rst_n || filter_state <= T_DONE);

  h_peak_range :
  assert property (@(posedge clk) !rst_n || !peak_loop || filter_peak < work_result.n_src);

  h_peak_start :
  assert property (@(posedge clk) !rst_n ||
      !(filter_state inside {T_READ, T_OWNER, T_DECIDE, T_PREDICT, T_PREDICT_WAIT}) ||
      filter_peak == '0);

  h_axis_range :
  assert property (@(posedge clk) !rst_n || (axis_loop ? filter_axis < 2'(TRACK_AXES) :
      filter_axis == '0));

  // Keep each engine busy exactly while the filter waits on it
  h_cordic_busy :
  assert property (@(posedge clk) !rst_n ||
      (cordic_wait ? (cordic_running != cordic_done) : !(cordic_running || cordic_done)));

  h_mul_legal :
  assert property (@(posedge clk) !rst_n || (mul_state <= M_SHIFT && (!mul_done || mul_state == M_IDLE)));

  h_mul_busy :
  assert property (@(posedge clk) !rst_n || mul_wait ||
      (mul_beside_cordic && cordic_running) || (mul_state == M_IDLE && !mul_done));

  h_mul_in_wait :
  assert property (@(posedge clk) !rst_n || !mul_wait || (mul_state != M_IDLE) != mul_done);

  h_mul_beside_cordic :
  assert property (@(posedge clk) !rst_n || !(mul_beside_cordic && cordic_running) ||
      (mul_state == mul_expected && mul_done == (cordic_iter == 4'd4)));

  // Tie the store port to the filter
  h_rmw_state :
  assert property (@(posedge clk) !rst_n || rmw_busy_q == (filter_busy && filter_state != T_READ));

  h_slot_index :
  assert property (@(posedge clk) !rst_n || !work_valid || slot_index_q == store_index);

  h_read_index :
  assert property (@(posedge clk) !rst_n || !rmw_busy_q || read_index_q == store_index);

  // Bound the ages of the record in work and the record held for wr
  h_update_age :
  assert property (@(posedge clk) !rst_n || !filter_busy || work_age_q <= work_bound);

  h_pass_age :
  assert property (@(posedge clk) !rst_n || !(work_valid && !work_update_q) ||
      work_age_q <= LATENCY_W'(PASS_WORK_MAX));

  h_out_age :
  assert property (@(posedge clk) !rst_n || !out_valid ||
      out_age_q <= (out_update_q ? LATENCY_W'(DONE_BOUND + 1) : LATENCY_W'(PASS_OUT_MAX)));

  // Reach both paths out, an abort during a read-modify-write and a held output
  c_update_leave :
  cover property (@(posedge clk) rst_n && give && out_update_q);

  c_pass_leave :
  cover property (@(posedge clk) rst_n && give && !out_update_q);

  c_abort_in_work :
  cover property (@(posedge clk) rst_n && sched_all_abort && work_valid && rmw_busy_q);

  // Reach the bound of the longest path, three peaks and the rate update
  c_longest_update :
  cover property (@(posedge clk) rst_n && leave && work_update_q && work_age_q == LATENCY_W'(DONE_BOUND));

  c_output_held :
  cover property (@(posedge clk) rst_n && track_wr_valid && !wr_track_ready);

endmodule
