# Mutant M129 against the design: jrt_sched_paths as jrt_box_ctrl builds it,
# the only place it is used (one path, 11-bit ages). The start value of the oldest-age search differs, and it
# is read only while no path head is valid, when it cannot make a path old.
# @MUTANT@ is the mutant's copy of the repository.
read_slang -I rtl rtl/jrt_sched_paths.v --top jrt_sched_paths
prep -flatten -top jrt_sched_paths
rename jrt_sched_paths gold
design -stash gold_design

read_slang -I rtl @MUTANT@/rtl/jrt_sched_paths.v --top jrt_sched_paths
prep -flatten -top jrt_sched_paths
rename jrt_sched_paths gate
design -stash gate_design

# The oldest age is left unmatched (dv/mutants/M129.names), and SAT settles
# every output and register from the cycle before
design -copy-from gold_design -as gold gold
design -copy-from gate_design -as gate gate
equiv_make -blacklist dv/mutants/M129.names gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_status -assert
