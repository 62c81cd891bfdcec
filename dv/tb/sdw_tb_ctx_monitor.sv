// Context write-back monitor

`timescale 1ns / 1ps

module sdw_tb_ctx_monitor
  import sdw_pkg::*;
#(
    parameter int unsigned RAM_W = 256,
    parameter string       BENCH = "top"
) (
    input logic                                   clk,
    input logic [CTX_GROUPS-1:0]                  ram_write,
    input logic [CTX_GROUPS-1:0][CTX_INDEX_W-1:0] ram_addr,
    input logic [CTX_GROUPS-1:0][      RAM_W-1:0] ram_wdata
);

  localparam int unsigned ZSUM_LSB = 144;
  localparam int unsigned SMIN_LSB = 192;
  localparam int unsigned SMAX_LSB = 208;
  localparam int unsigned EXPONENT_LSB = 240;
  localparam int unsigned ENTRIES = N_ELEM * (N_ELEM + 1) / 2;

  logic        [CTX_INDEX_W-1:0] want_index      [         $];
  logic        [      RAM_W-1:0] want_word       [         $];
  logic                          active = 1'b0;
  int unsigned                   expected = 0;
  int unsigned                   seen = 0;
  logic        [ CTX_GROUPS-1:0] got_groups = '0;
  logic        [CTX_INDEX_W-1:0] got_index;
  logic        [      RAM_W-1:0] got_word        [CTX_GROUPS];
  int                            log_fd = 0;

  // Load the model's write-backs
  task automatic load(input string path, input int unsigned count);
    int fd;
    logic [7:0] index;
    logic [RAM_W-1:0] word;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("TEST FAILED %s: ctx_writes %0d expected but %s is missing", BENCH, count, path);
      $fatal(1);
    end
    while ($fscanf(
        fd, "%h", index
    ) == 1) begin
      want_index.push_back(CTX_INDEX_W'(index));
      for (int group = 0; group < CTX_GROUPS; group++) begin
        if ($fscanf(fd, "%h", word) != 1) begin
          $display("TEST FAILED %s: %s ends inside write-back %0d", BENCH, path,
                   want_index.size() - 1);
          $fatal(1);
        end
        want_word.push_back(word);
      end
    end
    $fclose(fd);
    if (want_index.size() != count) begin
      $display("TEST FAILED %s: %s holds %0d write-backs, %0d expected", BENCH, path,
               want_index.size(), count);
      $fatal(1);
    end
    expected = count;
    active   = 1'b1;
    $display("%s: context monitor armed with %0d write-backs", BENCH, count);
  endtask

  // Log every write-back to a file instead, for a replay to compare
  task automatic log_to(input string path);
    log_fd = $fopen(path, "w");
    if (log_fd == 0) begin
      $display("TEST FAILED top: cannot open %s", path);
      $fatal(1);
    end
    $display("top: context monitor logs every write-back to %s", path);
  endtask

  // Mark a reset in the log and forget the groups of a write-back it cut
  task automatic log_reset();
    if (log_fd != 0) begin
      if (got_groups != '0) $fdisplay(log_fd, "cut %0d", got_index);
      $fdisplay(log_fd, "reset");
      $fflush(log_fd);
    end
    got_groups = '0;
  endtask

  task automatic log_writeback();
    if (got_groups != '1) begin
      $display("TEST FAILED top: write-back %0d of context %0d wrote groups %b only", seen,
               got_index, got_groups);
      $fatal(1);
    end
    $fwrite(log_fd, "%02h", got_index);
    for (int group = 0; group < CTX_GROUPS; group++) $fwrite(log_fd, " %064h", got_word[group]);
    $fwrite(log_fd, "\n");
    $fflush(log_fd);
    seen++;
    got_groups = '0;
  endtask

  // Report a wrong word field by field
  function automatic void report_word(input int unsigned group, input logic [RAM_W-1:0] got,
                                      input logic [RAM_W-1:0] want);
    for (int lane = 0; lane < CTX_GROUP_ENTRIES; lane++) begin
      if (group * CTX_GROUP_ENTRIES + lane < ENTRIES &&
          got[lane*MANT_W+:MANT_W] != want[lane*MANT_W+:MANT_W]) begin
        $display("  entry %0d is %h, model %h", group * CTX_GROUP_ENTRIES + lane,
                 got[lane*MANT_W+:MANT_W], want[lane*MANT_W+:MANT_W]);
      end
    end
    if (group == CTX_GROUPS - 1) begin
      $display("  zsum %h, model %h", got[ZSUM_LSB+:CTX_ZSUM_W], want[ZSUM_LSB+:CTX_ZSUM_W]);
      $display("  smin %h, model %h", got[SMIN_LSB+:SCALE_W], want[SMIN_LSB+:SCALE_W]);
      $display("  smax %h, model %h", got[SMAX_LSB+:SCALE_W], want[SMAX_LSB+:SCALE_W]);
      $display("  exponent %0d, model %0d", $signed(got[EXPONENT_LSB+:EXP_W]),
               $signed(want[EXPONENT_LSB+:EXP_W]));
    end
  endfunction

  // Compare a finished write-back with the model
  task automatic check_writeback();
    logic wrong;
    wrong = 1'b0;
    if (got_groups != '1) begin
      $display("TEST FAILED %s: write-back %0d of context %0d wrote groups %b only", BENCH, seen,
               got_index, got_groups);
      $fatal(1);
    end
    if (seen >= expected) begin
      $display("TEST FAILED %s: context write-back %0d (context %0d) beyond the %0d expected",
               BENCH, seen, got_index, expected);
      $fatal(1);
    end
    if (got_index != want_index[seen]) begin
      $display("TEST FAILED %s: write-back %0d went to context %0d, model %0d", BENCH, seen,
               got_index, want_index[seen]);
      $fatal(1);
    end
    for (int group = 0; group < CTX_GROUPS; group++) begin
      if (got_word[group] !== want_word[seen*CTX_GROUPS+group]) begin
        $display("write-back %0d, context %0d, group %0d differs:", seen, got_index, group);
        report_word(group, got_word[group], want_word[seen*CTX_GROUPS+group]);
        wrong = 1'b1;
      end
    end
    if (wrong) begin
      $display("TEST FAILED %s: write-back %0d of context %0d differs from the sequential merge",
               BENCH, seen, got_index);
      $fatal(1);
    end
    seen++;
    got_groups = '0;
  endtask

  // Collect the words of one write-back
  // Sample at the falling edge, where the RAM inputs hold what the next rising edge writes
  always @(negedge clk) begin
    if (active || log_fd != 0) begin
      for (int group = 0; group < CTX_GROUPS; group++) begin
        if (ram_write[group]) begin
          if (got_groups == '0) got_index = ram_addr[group];
          if (ram_addr[group] != got_index || got_groups[group]) begin
            $display(
                "TEST FAILED %s: group %0d written at context %0d inside write-back %0d of context %0d",
                BENCH, group, ram_addr[group], seen, got_index);
            $fatal(1);
          end
          got_groups[group] = 1'b1;
          got_word[group]   = ram_wdata[group];
        end
      end
      if (got_groups[CTX_GROUPS-1]) begin
        if (active) check_writeback();
        else log_writeback();
      end
    end
  end

endmodule
