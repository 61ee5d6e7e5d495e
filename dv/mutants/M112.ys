# Mutant M112 against the design: jrt_box_ctrl at the top level's sizes (the
# parameter defaults). The fault is in order_pending, which no output of the
# module reads. Only jrt_top_chk reads it, by a hierarchical reference.
# @MUTANT@ is the mutant's copy of the repository.
read_slang -I rtl rtl/jrt_fifo.v rtl/jrt_ready_lists.v rtl/jrt_sched_paths.v rtl/jrt_box_ctrl.v --top jrt_box_ctrl
prep -flatten -top jrt_box_ctrl
memory_map
opt_clean
rename jrt_box_ctrl gold
design -stash gold_design

read_slang -I rtl rtl/jrt_fifo.v rtl/jrt_ready_lists.v rtl/jrt_sched_paths.v @MUTANT@/rtl/jrt_box_ctrl.v --top jrt_box_ctrl
prep -flatten -top jrt_box_ctrl
memory_map
opt_clean
rename jrt_box_ctrl gate
design -stash gate_design

# Every output and register is matched by name, and induction settles the
# registers of the issue stages and the release order
design -copy-from gold_design -as gold gold
design -copy-from gate_design -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_struct
equiv_simple
equiv_induct
equiv_status -assert
