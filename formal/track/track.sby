[tasks]
# cover_update_full repeats cover_update without the cut points, and cover_longest reaches the
# latency bound of the helper invariants; both are run by hand
prove : cut
cover : cut
cover_update : cut
bmc : cut
cover_update_full
cover_longest : cut

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 10
cover_update: mode cover
cover_update: depth 83
cover_update: skip 81
cover_update_full: mode cover
cover_update_full: depth 83
cover_update_full: skip 81
cover_longest: mode cover
cover_longest: depth 238
cover_longest: skip 233
bmc: mode bmc
bmc: depth 12

[engines]
smtbmc yices

[script]
read_slang -D FORMAL sdw_pkg.sv sdw_ram_sp.sv sdw_track_atan.sv sdw_track_recip.sv sdw_track_cordic.sv sdw_track_mul.sv sdw_track_filter.sv sdw_track_store.sv sdw_track.sv sdw_track_prop.sv sdw_track_formal.sv --top sdw_track_formal
prep -top sdw_track_formal
flatten
# Free the filter's decisions and record fields, so that no property depends on the datapath
cut: cutpoint w:u_track.u_filter.valid_q w:u_track.u_filter.addr_equal_q w:u_track.u_filter.epoch_equal_q w:u_track.u_filter.timeout_q w:u_track.u_filter.rate_ok_q w:u_track.u_filter.misses_q w:u_track.u_filter.best_distance_q w:u_track.u_filter.best_peak_q w:u_track.u_filter.fields
opt_clean
async2sync
# An update record first leaves at step 82, so cover_update searches only steps 81 and 82
cover: chformal -cover -remove */u_prop.c_update_leave */u_prop.c_longest_update
cover_update: chformal -cover -remove */u_prop.c_pass_leave */u_prop.c_abort_in_work */u_prop.c_output_held */u_prop.c_longest_update
cover_update_full: chformal -cover -remove */u_prop.c_pass_leave */u_prop.c_abort_in_work */u_prop.c_output_held */u_prop.c_longest_update
cover_longest: chformal -cover -remove */u_prop.c_update_leave */u_prop.c_pass_leave */u_prop.c_abort_in_work */u_prop.c_output_held

[files]
../../rtl/common/sdw_pkg.sv
../../rtl/common/sdw_ram_sp.sv
../../rtl/units/sdw_track_atan.sv
../../rtl/units/sdw_track_recip.sv
../../rtl/units/sdw_track_cordic.sv
../../rtl/units/sdw_track_mul.sv
../../rtl/units/sdw_track_filter.sv
../../rtl/units/sdw_track_store.sv
../../rtl/units/sdw_track.sv
sdw_track_prop.sv
sdw_track_formal.sv
