# Mutant M134 against the design: jrt_setup_pick at jrt_setup's size inside
# jrt_setup_pick_found, which shows the index only while m_found is high.
# jrt_setup takes the index only on an accepted ray, and s_ready is low while
# no entry is free. @MUTANT@ is the mutant's copy of the repository.
read_slang -I rtl rtl/jrt_setup_pick.v dv/mutants/jrt_setup_pick_found.v --top jrt_setup_pick_found
prep -flatten -top jrt_setup_pick_found
rename jrt_setup_pick_found gold
design -stash gold_design

read_slang -I rtl @MUTANT@/rtl/jrt_setup_pick.v dv/mutants/jrt_setup_pick_found.v --top jrt_setup_pick_found
prep -flatten -top jrt_setup_pick_found
rename jrt_setup_pick_found gate
design -stash gate_design

# The unmasked index differs while no bit is set (dv/mutants/M134.names), so it
# is left unmatched, and SAT settles the shown index over every request
design -copy-from gold_design -as gold gold
design -copy-from gate_design -as gate gate
equiv_make -blacklist dv/mutants/M134.names gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_status -assert
