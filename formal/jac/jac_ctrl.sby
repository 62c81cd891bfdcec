[tasks]
prove
cover_done
cover_stall
cover_abort

[options]
prove: mode prove
prove: depth 8
cover_done: mode cover
cover_done: depth 301
cover_done: skip 300
cover_stall: mode cover
cover_stall: depth 298
cover_stall: skip 297
cover_abort: mode cover
cover_abort: depth 12

[engines]
prove: smtbmc yices
cover_done: smtbmc yices
cover_stall: smtbmc yices
cover_abort: smtbmc yices

[script]
# A job first finishes at step 300 and first stalls its output at step 297, so cover_done and
# cover_stall search only those steps, on the one schedule their assumptions leave
prove: read_slang sdw_pkg.sv sdw_jac_ctrl.sv sdw_jac_ctrl_prop.sv sdw_jac_ctrl_formal.sv --top sdw_jac_ctrl_formal
cover_done: read_slang -D COVER_SHORTEST sdw_pkg.sv sdw_jac_ctrl.sv sdw_jac_ctrl_prop.sv sdw_jac_ctrl_formal.sv --top sdw_jac_ctrl_formal
cover_stall: read_slang -D COVER_SHORTEST -D COVER_STALL sdw_pkg.sv sdw_jac_ctrl.sv sdw_jac_ctrl_prop.sv sdw_jac_ctrl_formal.sv --top sdw_jac_ctrl_formal
cover_abort: read_slang sdw_pkg.sv sdw_jac_ctrl.sv sdw_jac_ctrl_prop.sv sdw_jac_ctrl_formal.sv --top sdw_jac_ctrl_formal
prep -top sdw_jac_ctrl_formal
cover_done: chformal -cover -remove */*.c_abort_running */*.c_output_stall
cover_stall: chformal -cover -remove */*.c_abort_running */*.c_job_done
cover_abort: chformal -cover -remove */*.c_job_done */*.c_output_stall

[files]
../../rtl/common/sdw_pkg.sv
../../rtl/units/sdw_jac_ctrl.sv
sdw_jac_ctrl_prop.sv
sdw_jac_ctrl_formal.sv
