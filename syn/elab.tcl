# Elaboration check: no latch, loop, undriven or multiply driven net
yosys -import

set flist $::env(ELAB_FILELIST)
set top $::env(ELAB_TOP)

read_slang -f $flist --top $top
hierarchy -top $top
yosys proc
flatten
opt_clean

# Fail on any inferred latch
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

# Fail on undriven, multiply driven nets and combinational loops
check -assert
stat
