# Mutant M134 against the design: jrt_setup as the top level builds it
# (TAG_W=81), with the mutant's jrt_setup_pick as its free entry search, and
# every output compared in every cycle. @MUTANT@ is the mutant's copy of the
# repository. The multiplier is the same file on both sides and is kept as a
# black box.
read_slang -I rtl rtl/jrt_fifo.v rtl/jrt_fp_lzc.v rtl/jrt_fp_mul.v rtl/jrt_setup_pick.v rtl/jrt_setup_axes.v rtl/jrt_setup.v --top jrt_setup -G TAG_W=81 --blackboxed-module jrt_fp_mul
prep -flatten -top jrt_setup
hierarchy -top jrt_setup
memory_map
opt_clean
rename jrt_setup gold
design -stash gold_design

read_slang -I rtl rtl/jrt_fifo.v rtl/jrt_fp_lzc.v rtl/jrt_fp_mul.v @MUTANT@/rtl/jrt_setup_pick.v rtl/jrt_setup_axes.v rtl/jrt_setup.v --top jrt_setup -G TAG_W=81 --blackboxed-module jrt_fp_mul
prep -flatten -top jrt_setup
hierarchy -top jrt_setup
memory_map
opt_clean
rename jrt_setup gate
design -stash gate_design

# Only the picked entry differs, while no entry is free (dv/mutants/M134.names).
# Setup loads it only on an accepted ray, so SAT settles every register and
# output from the cycle's own inputs and state.
design -copy-from gold_design -as gold gold
design -copy-from gate_design -as gate gate
equiv_make -blacklist dv/mutants/M134.names gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_status -assert
