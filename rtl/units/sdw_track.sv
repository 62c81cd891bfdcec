// Per-tag angle tracks

module sdw_track
  import sdw_pkg::*;
#(
    parameter int unsigned TICK_CYCLES = CTX_TICK_CYCLES,
    parameter int unsigned SWEEP_LOG2  = CTX_SWEEP_LOG2
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           sched_all_abort,
    input  logic                           search_track_valid,
    output logic                           track_search_ready,
    input  sdw_result_t                    search_track_result,
    input  sdw_job_desc_t     [N_JOBS-1:0] sched_all_desc,
    input  sdw_track_job_t    [N_JOBS-1:0] sched_track_job,
    input  sdw_track_clear_t               sched_track_clear,
    input  logic                           cfg_track_epoch_wrap,
    output logic                           track_wr_valid,
    input  logic                           wr_track_ready,
    output sdw_track_result_t              track_wr_result
);

  // Input buffer
  logic take_enable_q;
  logic in_valid_q;
  sdw_result_t in_result_q;

  // Record in work
  logic work_valid_q;
  logic work_update_q;
  sdw_result_t work_result_q;
  logic [DEV_ADDR_W-1:0] work_dev_addr_q;
  logic [EPOCH_W-1:0] work_epoch_q;
  logic [TS_W-1:0] work_timestamp_q;
  sdw_track_param_t work_param_q;
  logic [TRACK_INDEX_W-1:0] work_index_q;

  // Output register
  logic out_valid_q;
  sdw_track_result_t out_result_q;

  logic take;
  logic enter;
  logic enter_update;
  logic leave;
  logic out_free;
  sdw_job_desc_t in_desc;
  sdw_track_job_t in_job;

  logic filter_finish;
  sdw_track_fields_t filter_fields;
  logic store_read;
  logic store_write;
  sdw_track_word_t store_write_word;
  sdw_track_word_t store_read_word;
  logic store_read_valid;

  // Take a result into the free input buffer
  assign track_search_ready = take_enable_q && !in_valid_q;
  assign take = search_track_valid && track_search_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_enable_q <= 1'b0;
    end else begin
      take_enable_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else if (sched_all_abort) begin
      in_valid_q <= 1'b0;
    end else if (take) begin
      in_valid_q <= 1'b1;
    end else if (enter) begin
      in_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      in_result_q <= search_track_result;
    end
  end

  // Move the buffered result into work with its job fields
  assign in_desc = sched_all_desc[in_result_q.tag.slot];
  assign in_job = sched_track_job[in_result_q.tag.slot];
  assign enter_update = in_job.param.enable && (in_result_q.n_src != '0);
  assign out_free = !out_valid_q || wr_track_ready;
  assign leave = work_valid_q && (work_update_q ? filter_finish : out_free);
  assign enter = in_valid_q && (!work_valid_q || leave) && !sched_all_abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      work_valid_q <= 1'b0;
    end else if (sched_all_abort) begin
      work_valid_q <= 1'b0;
    end else if (enter) begin
      work_valid_q <= 1'b1;
    end else if (leave) begin
      work_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (enter) begin
      work_update_q    <= enter_update;
      work_result_q    <= in_result_q;
      work_dev_addr_q  <= in_desc.hdr.dev_addr;
      work_epoch_q     <= in_desc.epoch;
      work_timestamp_q <= in_desc.hdr.timestamp;
      work_param_q     <= in_job.param;
      work_index_q     <= in_job.index;
    end
  end

  sdw_track_filter u_filter (
      .clk             (clk),
      .rst_n           (rst_n),
      .clr             (sched_all_abort),
      .start           (enter && enter_update),
      .peaks           (work_result_q.peak),
      .n_src           (work_result_q.n_src),
      .job_dev_addr    (work_dev_addr_q),
      .job_epoch       (work_epoch_q),
      .job_timestamp   (work_timestamp_q),
      .job_param       (work_param_q),
      .store_read      (store_read),
      .store_write     (store_write),
      .store_write_word(store_write_word),
      .store_read_word (store_read_word),
      .store_read_valid(store_read_valid),
      .finish_ready    (out_free),
      .finish          (filter_finish),
      .fields          (filter_fields)
  );

  sdw_track_store #(
      .TICK_CYCLES(TICK_CYCLES),
      .SWEEP_LOG2 (SWEEP_LOG2)
  ) u_store (
      .clk       (clk),
      .rst_n     (rst_n),
      .read      (store_read),
      .write     (store_write),
      .index     (work_index_q),
      .write_word(store_write_word),
      .read_word (store_read_word),
      .read_valid(store_read_valid),
      .clear     (sched_track_clear),
      .epoch_wrap(cfg_track_epoch_wrap)
  );

  // Hold the finished record for wr
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (sched_all_abort) begin
      out_valid_q <= 1'b0;
    end else if (leave) begin
      out_valid_q <= 1'b1;
    end else if (wr_track_ready) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (leave) begin
      out_result_q.result <= work_result_q;
      out_result_q.fields <= work_update_q ? filter_fields : '0;
    end
  end

  assign track_wr_valid  = out_valid_q;
  assign track_wr_result = out_result_q;

endmodule
