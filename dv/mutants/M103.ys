# Mutant M103 against the design: jrt_slot_queue with six sources, as the end
# queue of jrt_finish_ctrl has, inside jrt_slot_queue_valid, which shows the
# leaving slot only while m_valid is high. @MUTANT@ is the mutant's copy of the
# repository.
read_slang -I rtl rtl/jrt_intake_pick.v rtl/jrt_slot_queue.v dv/mutants/jrt_slot_queue_valid.v --top jrt_slot_queue_valid
prep -flatten -top jrt_slot_queue_valid
hierarchy -top jrt_slot_queue_valid
opt_clean
rename jrt_slot_queue_valid gold
design -stash gold_design

read_slang -I rtl rtl/jrt_intake_pick.v @MUTANT@/rtl/jrt_slot_queue.v dv/mutants/jrt_slot_queue_valid.v --top jrt_slot_queue_valid
prep -flatten -top jrt_slot_queue_valid
hierarchy -top jrt_slot_queue_valid
opt_clean
rename jrt_slot_queue_valid gate
design -stash gate_design

# The output slot register differs until the first slot leaves, while m_valid
# is low, so it is left unmatched (dv/mutants/M103.names). The shown slot holds
# by induction, because a slot that is shown was shown or picked a cycle before.
design -copy-from gold_design -as gold gold
design -copy-from gate_design -as gate gate
equiv_make -blacklist dv/mutants/M103.names gold gate equiv
hierarchy -top equiv
equiv_simple -short
equiv_induct -undef -seq 2
equiv_status -assert
