// Peaks kept after the separation rule

module sdw_search_pick
  import sdw_pkg::*;
(
    input  logic      [MAX_SRC-1:0] valid,
    input  sdw_peak_t [MAX_SRC-1:0] point,
    input  logic      [  SRC_W-1:0] n_max,
    output logic      [  SRC_W-1:0] n_src,
    output sdw_peak_t [MAX_SRC-1:0] peak
);

  localparam int unsigned AZ_TURN = 3600;

  logic             close_10;
  logic             close_20;
  logic             close_21;
  logic             keep_1;
  logic             keep_2;
  logic [SRC_W-1:0] kept;

  // Two points within the separation, azimuth taken round the circle or ignored near the zenith
  function automatic logic close(input sdw_peak_t first, input sdw_peak_t second);
    logic [EL_W-1:0] el_gap;
    logic [AZ_W-1:0] az_gap;
    el_gap = (first.el > second.el) ? first.el - second.el : second.el - first.el;
    az_gap = (first.az > second.az) ? first.az - second.az : second.az - first.az;
    return (el_gap <= EL_W'(SEARCH_SEP)) &&
        (az_gap <= AZ_W'(SEARCH_SEP) || az_gap >= AZ_W'(AZ_TURN - SEARCH_SEP) ||
         (first.el <= EL_W'(SEARCH_SEP) && second.el <= EL_W'(SEARCH_SEP)));
  endfunction

  // Keep each point unless it is close to a point kept before it
  assign close_10 = close(point[1], point[0]);
  assign close_20 = close(point[2], point[0]);
  assign close_21 = close(point[2], point[1]);
  assign keep_1 = valid[1] && !close_10;
  assign keep_2 = valid[2] && !close_20 && !(keep_1 && close_21);
  assign kept = SRC_W'(valid[0]) + SRC_W'(keep_1) + SRC_W'(keep_2);
  assign n_src = (kept < n_max) ? kept : n_max;

  // Close up the kept points and clear the peaks past n_src
  always_comb begin
    sdw_peak_t packed_peak[MAX_SRC];
    packed_peak[0] = point[0];
    packed_peak[1] = keep_1 ? point[1] : point[2];
    packed_peak[2] = point[2];
    for (int m = 0; m < MAX_SRC; m++) begin
      peak[m] = (SRC_W'(m) < n_src) ? packed_peak[m] : '0;
    end
  end

endmodule
