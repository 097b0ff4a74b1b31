# Elaboration check: the design reads, and has no latch, loop, undriven or
# multiply driven net. Called from the Makefile with ELAB_TOP and ELAB_F set.
yosys -import

set top $::env(ELAB_TOP)
set flist $::env(ELAB_F)

read_slang --top $top -f $flist -f rtl/bv_models.f
hierarchy -check -top $top
yosys proc
flatten
opt_clean
check -assert
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
source syn/crossing.tcl
