[tasks]
# prove_full and induct_full repeat prove and induct at the product's 16-element matrix. bmc is run
# by hand to find the counterexamples of planted faults.
prove : default small pdr
induct : default small kind
cover : default guided
cover_deep : default guided
prove_full : full pdr
induct_full : full kind
bmc : small

[options]
pdr: mode prove
kind: mode prove
kind: depth 4
cover: mode cover
cover: depth 56
cover_deep: mode cover
cover_deep: depth 96
cover_deep: skip 94
bmc: mode bmc
bmc: depth 100

[engines]
pdr: abc pdr
kind: smtbmc yices
guided: smtbmc yices
bmc: abc bmc3

[script]
small: read_slang sdw_pkg.sv sdw_ram_sp.sv sdw_ctx_lane.sv sdw_ctx_merge.sv sdw_ctx_lookup.sv sdw_ctx.sv sdw_ctx_prop.sv sdw_ctx_formal.sv --top sdw_ctx_formal
full: read_slang -G MATRIX_N=16 sdw_pkg.sv sdw_ram_sp.sv sdw_ctx_lane.sv sdw_ctx_merge.sv sdw_ctx_lookup.sv sdw_ctx.sv sdw_ctx_prop.sv sdw_ctx_formal.sv --top sdw_ctx_formal
guided: read_slang -D COVER_GUIDE sdw_pkg.sv sdw_ram_sp.sv sdw_ctx_lane.sv sdw_ctx_merge.sv sdw_ctx_lookup.sv sdw_ctx.sv sdw_ctx_prop.sv sdw_ctx_formal.sv --top sdw_ctx_formal
prep -top sdw_ctx_formal
flatten
opt -full
memory_map
opt -full
async2sync
# The PDR tasks take the twelve assertions that PDR closes. The k-induction tasks assume them and
# prove the merge ordering with its helper invariants.
pdr: chformal -assert -remove */u_prop.a_merge_reads_latest */u_prop.a_back_source_fresh */u_prop.a_hit_own_way */u_prop.a_miss_no_way */u_prop.a_ways_unique */u_prop.a_ways_fresh */u_prop.a_buffer_fresh */u_prop.a_front_read_fresh */u_prop.a_front_wait_fresh */u_prop.a_forward_same_tag
pdr: chformal -assert -remove */u_prop.a_front_back_same_way */u_prop.a_front_unique */u_prop.a_back_unique */u_prop.a_front_way_tag */u_prop.a_back_way_tag */u_prop.a_held_while_issuing */u_prop.a_merging_state */u_prop.a_buffer_valid_after_merge */u_prop.a_read_after_issue */u_prop.a_writeback_fresh
pdr: chformal -assert -remove */a_read_word_held */a_lookup_addr_form */a_front_state_legal */a_lookup_state_legal */a_lookup_with_front */a_merge_steps */a_held_in_merge */g_way_addr*
kind: chformal -assert -assert2assume */a_front_not_evicted */u_prop.a_abort_* */u_prop.a_pinned_* */u_prop.a_wait_* */u_prop.a_read_in_set */u_prop.a_write_in_set */u_prop.a_read_port_free
cover: chformal -cover -remove */u_prop.c_third_merge */u_prop.c_read
cover_deep: chformal -cover -remove */u_prop.c_second_merge */u_prop.c_forward */u_prop.c_wait */u_prop.c_evict_in_flight
setundef -zero -init w:u_ctx.u_lookup.g_tag_ram*

[files]
../../rtl/common/sdw_pkg.sv
../../rtl/common/sdw_ram_sp.sv
../../rtl/units/sdw_ctx_lane.sv
../../rtl/units/sdw_ctx_merge.sv
../../rtl/units/sdw_ctx_lookup.sv
../../rtl/units/sdw_ctx.sv
sdw_ctx_prop.sv
sdw_ctx_formal.sv
