# Consumer half of the M18 proof: jrt_pop_ctrl and the offset and code fields
# of the ray buffer, wired as in jrt_top (dv/mutants/jrt_pop_next.v), with any
# entry at all while the pop found nothing (IDLE=1) against the entry as it is
read_slang -I rtl rtl/jrt_intake_pick.v rtl/jrt_slot_queue.v rtl/jrt_pop_ctrl.v rtl/jrt_ray_field.v dv/mutants/jrt_pop_next.v --top jrt_pop_next -G IDLE=0
prep -flatten -top jrt_pop_next
memory_map
opt_clean
rename jrt_pop_next gold
design -stash gold_design

read_slang -I rtl rtl/jrt_intake_pick.v rtl/jrt_slot_queue.v rtl/jrt_pop_ctrl.v rtl/jrt_ray_field.v dv/mutants/jrt_pop_next.v --top jrt_pop_next -G IDLE=1
prep -flatten -top jrt_pop_next
memory_map
opt_clean
rename jrt_pop_next gate
design -stash gate_design

# Every signal of the same name is matched except the entry that the pop step
# sees and the lane data it writes (dv/mutants/M18.consumer.names)
design -copy-from gold_design -as gold gold
design -copy-from gate_design -as gate gate
equiv_make -blacklist dv/mutants/M18.consumer.names gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_status -assert
