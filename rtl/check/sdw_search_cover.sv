// Search cover points

module sdw_search_cover
  import sdw_pkg::*;
#(
    parameter int unsigned ANG_W = 14
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    zoom_can_start,
    input logic                    zoom_second_q,
    input logic                    zoom_issuing_q,
    input logic signed [ANG_W-1:0] centre_el,
    input logic signed [ANG_W-1:0] zoom_el_q,
    input logic signed [ANG_W-1:0] zoom_az_q
);

  // Zenith row centre and full turn, in tenths of a degree
  localparam int signed ZENITH_ZOOM_EL = 15;
  localparam int signed AZ_TURN = 3600;
  localparam int signed AZ_HALF_TURN = 1800;

  // First zoom centred on the zenith row
  c_zoom_zenith_row :
  cover property (@(posedge clk) disable iff (!rst_n)
      zoom_can_start && !zoom_second_q && centre_el == ANG_W'(ZENITH_ZOOM_EL));

  // Zoom points past the zenith, reflected
  c_zoom_over_zenith :
  cover property (@(posedge clk) disable iff (!rst_n) zoom_issuing_q && zoom_el_q < 0);

  // Zoom points across azimuth 0 and 360 degrees.
  // A window that is not reflected ends below 360 degrees, so only a reflected point passes it.
  c_zoom_az_below_zero :
  cover property (@(posedge clk) disable iff (!rst_n)
      zoom_issuing_q && zoom_el_q >= 0 && zoom_az_q < 0);

  c_zoom_az_past_turn :
  cover property (@(posedge clk) disable iff (!rst_n)
      zoom_issuing_q && zoom_el_q < 0 && zoom_az_q >= ANG_W'(AZ_TURN - AZ_HALF_TURN));

endmodule

bind sdw_search sdw_search_cover u_sdw_search_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .zoom_can_start(zoom_can_start),
    .zoom_second_q (zoom_second_q),
    .zoom_issuing_q(zoom_issuing_q),
    .centre_el     (centre_el),
    .zoom_el_q     (zoom_el_q),
    .zoom_az_q     (zoom_az_q)
);
