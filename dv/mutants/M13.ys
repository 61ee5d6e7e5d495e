# Mutant M13 against the design: jrt_setup as the top level builds it
# (TAG_W=81). @MUTANT@ is the mutant's copy of the repository.

# The mutant counts quotients down (0, 3, 2) where the design counts up
# (0, 1, 2), so each got_reg word is matched through the map in M13.enc,
# which pairs every count with its negative. Both reach 2 on the same return.
# The multiplier is the same file on both sides and is kept as one black box.
read_slang -I rtl rtl/jrt_fifo.v rtl/jrt_fp_lzc.v rtl/jrt_fp_mul.v rtl/jrt_setup_pick.v rtl/jrt_setup_axes.v rtl/jrt_setup.v --top jrt_setup -G TAG_W=81 --blackboxed-module jrt_fp_mul
prep -flatten -top jrt_setup
hierarchy -top jrt_setup
memory_map
opt_clean
rename jrt_setup gold
design -stash gold_design

read_slang -I rtl rtl/jrt_fifo.v rtl/jrt_fp_lzc.v rtl/jrt_fp_mul.v rtl/jrt_setup_pick.v rtl/jrt_setup_axes.v @MUTANT@/rtl/jrt_setup.v --top jrt_setup -G TAG_W=81 --blackboxed-module jrt_fp_mul
prep -flatten -top jrt_setup
hierarchy -top jrt_setup
memory_map
opt_clean
rename jrt_setup gate
design -stash gate_design

# Every register is matched, the counts through the map, so SAT settles each
# one from the cycle before. Reset clears every count to 0 on both sides.
design -copy-from gold_design -as gold gold
design -copy-from gate_design -as gate gate
equiv_make -encfile dv/mutants/M13.enc gold gate equiv
hierarchy -top equiv
equiv_struct
equiv_simple -short
equiv_status -assert
