// Search cover points

module sdw_search_cover
  import sdw_pkg::*;
#(
    parameter int unsigned ANG_W = 14
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    start,
    input logic        [SRC_W-1:0] count,
    input logic signed [ANG_W-1:0] start_el [MAX_SRC],
    input logic                    issuing_q,
    input logic signed [ANG_W-1:0] point_el,
    input logic signed [ANG_W-1:0] point_az
);

  // Zenith zoom centre and full turn, in tenths of a degree
  localparam int signed ZENITH_ZOOM_EL = 15;
  localparam int signed AZ_TURN = 3600;
  localparam int signed AZ_HALF_TURN = 1800;

  logic zenith_start;

  // Flag a first zoom started from the zenith rule
  // Coarse rows lie on multiples of 3 degrees, so only the zenith rule starts at 1.5 degrees.
  always_comb begin
    zenith_start = 1'b0;
    for (int d = 0; d < MAX_SRC; d++) begin
      if (SRC_W'(d) < count && start_el[d] == ANG_W'(ZENITH_ZOOM_EL)) begin
        zenith_start = 1'b1;
      end
    end
  end

  // First zoom centred on the zenith row
  c_zoom_zenith_row :
  cover property (@(posedge clk) disable iff (!rst_n) start && zenith_start);

  // Zoom points past the zenith, reflected
  c_zoom_over_zenith :
  cover property (@(posedge clk) disable iff (!rst_n) issuing_q && point_el < 0);

  // Zoom points across azimuth 0 and 360 degrees, before the wrap
  c_zoom_az_below_zero :
  cover property (@(posedge clk) disable iff (!rst_n) issuing_q && point_el >= 0 && point_az < 0);

  c_zoom_az_past_turn :
  cover property (@(posedge clk) disable iff (!rst_n)
      issuing_q && ((point_el >= 0 && point_az >= ANG_W'(AZ_TURN)) ||
                    (point_el < 0 && point_az >= ANG_W'(AZ_TURN - AZ_HALF_TURN))));

endmodule

bind sdw_search_zoom sdw_search_cover u_sdw_search_cover (
    .clk      (clk),
    .rst_n    (rst_n),
    .start    (start),
    .count    (count),
    .start_el (start_el),
    .issuing_q(issuing_q),
    .point_el (point_el),
    .point_az (point_az)
);
