// Ring writer cover points

module sdw_wr_cover
  import sdw_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 wr_sched_issue,
    input logic           [7:0] record_status,
    input logic                 record_dual,
    input logic                 record_ref_outside,
    input sdw_ring_cfg_t        cfg_wr_ring,
    input sdw_ring_stat_t       wr_cfg_stat,
    input logic                 wr_cfg_drop
);

  logic [RING_W-1:0] stall_q;
  logic              ring_stall;
  logic [       7:0] status;

  assign ring_stall = (wr_cfg_stat.stall_cycles != stall_q) && !cfg_wr_ring.drop_mode;
  assign status = record_status;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_q <= '0;
    end else begin
      stall_q <= wr_cfg_stat.stall_cycles;
    end
  end

  // Ring full
  c_ring_full_stall :
  cover property (@(posedge clk) disable iff (!rst_n) ring_stall);

  c_ring_drop :
  cover property (@(posedge clk) disable iff (!rst_n) wr_cfg_drop);

  // Record kinds, from the status byte of the record being issued
  c_record_ok :
  cover property (@(posedge clk) disable iff (!rst_n) wr_sched_issue && status == ST_OK);

  c_record_no_source :
  cover property (@(posedge clk) disable iff (!rst_n) wr_sched_issue && status == ST_NO_SOURCE);

  c_record_accumulated :
  cover property (@(posedge clk) disable iff (!rst_n) wr_sched_issue && status == ST_ACCUMULATED);

  c_record_aborted :
  cover property (@(posedge clk) disable iff (!rst_n) wr_sched_issue && status == ST_ABORTED);

  c_record_err_header :
  cover property (@(posedge clk) disable iff (!rst_n) wr_sched_issue && status == ST_ERR_HEADER);

  c_record_err_length :
  cover property (@(posedge clk) disable iff (!rst_n) wr_sched_issue && status == ST_ERR_LENGTH);

  c_record_err_trunc :
  cover property (@(posedge clk) disable iff (!rst_n) wr_sched_issue && status == ST_ERR_TRUNC);

  c_record_err_antenna :
  cover property (@(posedge clk) disable iff (!rst_n) wr_sched_issue && status == ST_ERR_ANTENNA);

  c_record_err_sat :
  cover property (@(posedge clk) disable iff (!rst_n) wr_sched_issue && status == ST_ERR_SAT);

  c_record_err_power :
  cover property (@(posedge clk) disable iff (!rst_n) wr_sched_issue && status == ST_ERR_POWER);

  c_record_err_offset :
  cover property (@(posedge clk) disable iff (!rst_n) wr_sched_issue && status == ST_ERR_OFFSET);

  c_record_err_cohere :
  cover property (@(posedge clk) disable iff (!rst_n) wr_sched_issue && status == ST_ERR_COHERE);

  // Record flags of dual banks
  c_record_dual :
  cover property (@(posedge clk) disable iff (!rst_n) wr_sched_issue && record_dual);

  c_record_dual_aborted :
  cover property (@(posedge clk) disable iff (!rst_n)
      wr_sched_issue && record_dual && status == ST_ABORTED);

  c_record_dual_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      wr_sched_issue && record_dual && status >= 8'h10);

  c_record_ref_outside :
  cover property (@(posedge clk) disable iff (!rst_n) wr_sched_issue && record_ref_outside);

endmodule

bind sdw_wr sdw_wr_cover u_sdw_wr_cover (
    .clk               (clk),
    .rst_n             (rst_n),
    .wr_sched_issue    (wr_sched_issue),
    .record_status     (record_q[0][23:16]),
    .record_dual       (record_q[0][REC_DUAL_BIT]),
    .record_ref_outside(record_q[0][REC_REF_OUTSIDE_BIT]),
    .cfg_wr_ring       (cfg_wr_ring),
    .wr_cfg_stat       (wr_cfg_stat),
    .wr_cfg_drop       (wr_cfg_drop)
);
