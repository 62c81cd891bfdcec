[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 100

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL sdw_pkg.sv sdw_ram_sp.sv sdw_track_atan.sv sdw_track_recip.sv sdw_track_cordic.sv sdw_track_mul.sv sdw_track_filter.sv sdw_track_store.sv sdw_track.sv sdw_track_prop.sv sdw_track_formal.sv --top sdw_track_formal
prep -top sdw_track_formal
flatten
prove: cutpoint w:u_track.u_filter.valid_q w:u_track.u_filter.addr_equal_q w:u_track.u_filter.epoch_equal_q w:u_track.u_filter.timeout_q w:u_track.u_filter.rate_ok_q w:u_track.u_filter.misses_q w:u_track.u_filter.best_distance_q w:u_track.u_filter.best_peak_q w:u_track.u_filter.fields
opt_clean
stat
async2sync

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
