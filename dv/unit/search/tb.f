dv/common/sdw_tb_pkg.sv
rtl/common/sdw_pkg.sv
rtl/units/sdw_sine_rom.sv
rtl/units/sdw_steer_sine.sv
rtl/units/sdw_steer.sv
rtl/units/sdw_search_rank.sv
rtl/units/sdw_search_zoom.sv
rtl/units/sdw_search_pick.sv
rtl/units/sdw_search_nms.sv
rtl/units/sdw_search_mul.sv
rtl/units/sdw_search_fold.sv
rtl/units/sdw_search_dot.sv
rtl/units/sdw_search_norm.sv
rtl/units/sdw_search_square.sv
rtl/units/sdw_search_cost.sv
rtl/units/sdw_search.sv
rtl/check/sdw_search_chk.sv
rtl/check/sdw_search_zoom_chk.sv
rtl/check/sdw_search_cover.sv
dv/unit/search/tb_search.sv
