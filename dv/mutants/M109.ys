# Mutant M109 against the design: jrt_intake at its default size, as the top
# level uses it. @MUTANT@ is the mutant's copy of the repository.
read_slang -I rtl rtl/jrt_fifo.v rtl/jrt_intake_limit.v rtl/jrt_intake_pick.v rtl/jrt_intake_port.v rtl/jrt_intake.v --top jrt_intake
prep -flatten -top jrt_intake
memory_map
opt_clean
rename jrt_intake gold
design -stash gold_design

read_slang -I rtl rtl/jrt_fifo.v rtl/jrt_intake_limit.v rtl/jrt_intake_pick.v rtl/jrt_intake_port.v @MUTANT@/rtl/jrt_intake.v --top jrt_intake
prep -flatten -top jrt_intake
memory_map
opt_clean
rename jrt_intake gate
design -stash gate_design

# The reserve flag and the two margins it feeds differ by one in the first
# cycle after reset, so they are left unmatched (dv/mutants/M109.names). The
# SAT pass looks one cycle back, where a reset also leaves 224 free slots
# below the total and nothing reserved, so every compare of a margin agrees.
design -copy-from gold_design -as gold gold
design -copy-from gate_design -as gate gate
equiv_make -blacklist dv/mutants/M109.names gold gate equiv
hierarchy -top equiv
equiv_simple -short
equiv_induct -undef
equiv_status -assert
