[tasks]
# deep checks the merge ordering to depth 112 and is run by hand (about 18 minutes of processor time)
# cover reaches a lookup waiting on a pinned victim and is run by hand (the two merge covers need
# a second job of a tag, past its depth)
prove : default
bmc : default
deep
cover

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 48
deep: mode bmc
deep: depth 112
cover: mode cover
cover: depth 96

[engines]
prove: abc pdr
bmc: smtbmc yices
deep: abc bmc3
cover: smtbmc yices

[script]
read_slang sdw_pkg.sv sdw_ram_sp.sv sdw_ctx_lane.sv sdw_ctx_merge.sv sdw_ctx_lookup.sv sdw_ctx.sv sdw_ctx_prop.sv sdw_ctx_formal.sv --top sdw_ctx_formal
prep -top sdw_ctx_formal
flatten
opt -full
memory_map
opt -full
async2sync
prove: chformal -assert -remove */u_prop.a_merge_reads_latest
cover: chformal -cover -remove */u_prop.c_forward */u_prop.c_read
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
