# Mutant M68 against the design: jrt_hit_list inside jrt_hit_list_valid, which
# shows the head only while m_valid is high. @MUTANT@ is the mutant's copy of
# the repository. M68.consumer.ys covers the head while m_valid is low.
read_slang -I rtl rtl/jrt_hit_list.v dv/mutants/jrt_hit_list_valid.v --top jrt_hit_list_valid
prep -flatten -top jrt_hit_list_valid
hierarchy -top jrt_hit_list_valid
memory_map
opt_clean
rename jrt_hit_list_valid gold
design -stash gold_design

read_slang -I rtl @MUTANT@/rtl/jrt_hit_list.v dv/mutants/jrt_hit_list_valid.v --top jrt_hit_list_valid
prep -flatten -top jrt_hit_list_valid
hierarchy -top jrt_hit_list_valid
memory_map
opt_clean
rename jrt_hit_list_valid gate
design -stash gate_design

# The head register differs for the cycle after reset, when the list is empty,
# so it is left unmatched (dv/mutants/M68.names). The shown head is matched and
# holds by induction, because a head that is shown was shown or loaded a cycle
# before. The step starts from one cycle in which every matched signal agrees,
# which the two copies do in the state they start in.
design -copy-from gold_design -as gold gold
design -copy-from gate_design -as gate gate
equiv_make -blacklist dv/mutants/M68.names gold gate equiv
hierarchy -top equiv
equiv_simple -short
equiv_induct -undef -seq 1
equiv_status -assert
