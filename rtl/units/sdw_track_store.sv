// Track store and its valid bits

module sdw_track_store
  import sdw_pkg::*;
#(
    parameter int unsigned TICK_CYCLES = CTX_TICK_CYCLES,
    parameter int unsigned SWEEP_LOG2  = CTX_SWEEP_LOG2
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 read,
    input  logic                                 write,
    input  logic             [TRACK_INDEX_W-1:0] index,
    input  sdw_track_word_t                      write_word,
    output sdw_track_word_t                      read_word,
    output logic                                 read_valid,
    input  sdw_track_clear_t                     clear,
    input  logic                                 epoch_wrap
);

  localparam int unsigned RAM_W = 256;
  localparam int unsigned WORD_W = $bits(sdw_track_word_t);
  localparam int unsigned TICK_W = (TICK_CYCLES > 1) ? $clog2(TICK_CYCLES) : 1;

  if (WORD_W > RAM_W) begin : g_bad_word
    $error("sdw_track_store: the track word does not fit the macro");
  end

  logic [N_TRACKS-1:0] valid_q;
  logic [N_TRACKS-1:0] used_q;
  logic [N_TRACKS-1:0] zero_q;
  logic [N_TRACKS-1:0] valid_next;
  logic [N_TRACKS-1:0] used_next;
  logic read_valid_q;

  logic [TICK_W-1:0] tick_count_q;
  logic [SWEEP_LOG2-1:0] sweep_count_q;
  logic tick;
  logic sweep;

  logic [RAM_W-1:0] ram_wdata;
  logic [RAM_W-1:0] ram_rdata;

  // Keep the tracks in one macro
  assign ram_wdata = RAM_W'(write_word);

  sdw_ram_sp #(
      .DEPTH(N_TRACKS),
      .WIDTH(RAM_W)
  ) u_ram (
      .clk  (clk),
      .ce   (read || write),
      .we   (write),
      .addr (index),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  assign read_word = sdw_track_word_t'(ram_rdata[WORD_W-1:0]);

  // Sample the valid bit with the read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else if (read) begin
      read_valid_q <= valid_q[index];
    end
  end

  assign read_valid = read_valid_q;

  // Count microsecond ticks to the idle sweep
  assign tick = (tick_count_q == TICK_W'(TICK_CYCLES - 1));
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

  // Invalidate on a wrap, a sweep or a clear, then apply the write
  always_comb begin
    valid_next = valid_q;
    used_next  = used_q;
    if (epoch_wrap) begin
      valid_next = valid_next & ~zero_q;
    end
    if (sweep) begin
      valid_next = valid_next & used_q;
      used_next  = '0;
    end
    for (int job = 0; job < N_JOBS; job++) begin
      if (clear.valid[job]) valid_next[clear.index[job]] = 1'b0;
    end
    if (write) begin
      valid_next[index] = 1'b1;
      used_next[index]  = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      used_q  <= '0;
      zero_q  <= '0;
    end else begin
      valid_q <= valid_next;
      used_q  <= used_next;
      if (write) begin
        zero_q[index] <= (write_word.epoch == '0);
      end
    end
  end

endmodule
