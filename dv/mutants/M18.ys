# Mutant M18 against the design: jrt_stack at its default size, inside
# jrt_stack_found, which shows m_pop_entry only while m_pop_found is high.
# M18.consumer.ys covers the entry while nothing is found. @MUTANT@ is the
# mutant's copy of the repository.

# The bank RAMs and jrt_spill are the same files on both sides. They are cut
# out as ports, so their inputs are compared and their outputs are shared.
read_slang -I rtl rtl/fakeregfile_32x46.v rtl/fakeregfile_64x64.v rtl/fakeregfile_128x64.v rtl/jrt_ram_1r1w.v rtl/jrt_fp_cmp.v rtl/jrt_intake_pick.v rtl/jrt_sched_first.v rtl/jrt_sched_rotate.v rtl/jrt_stage_limits.v rtl/jrt_spill.v rtl/jrt_stack.v dv/mutants/jrt_stack_found.v --top jrt_stack_found --no-implicit-memories --blackboxed-module jrt_ram_1r1w --blackboxed-module jrt_spill
prep -flatten -top jrt_stack_found
hierarchy -top jrt_stack_found
expose -evert
opt_clean
rename jrt_stack_found gold
design -stash gold_design

read_slang -I rtl rtl/fakeregfile_32x46.v rtl/fakeregfile_64x64.v rtl/fakeregfile_128x64.v rtl/jrt_ram_1r1w.v rtl/jrt_fp_cmp.v rtl/jrt_intake_pick.v rtl/jrt_sched_first.v rtl/jrt_sched_rotate.v rtl/jrt_stage_limits.v rtl/jrt_spill.v @MUTANT@/rtl/jrt_stack.v dv/mutants/jrt_stack_found.v --top jrt_stack_found --no-implicit-memories --blackboxed-module jrt_ram_1r1w --blackboxed-module jrt_spill
prep -flatten -top jrt_stack_found
hierarchy -top jrt_stack_found
expose -evert
opt_clean
rename jrt_stack_found gate
design -stash gate_design

# Every signal of the same name is matched, except the top index and the pop
# entry it selects (dv/mutants/M18.names), which differ while nothing is found
design -copy-from gold_design -as gold gold
design -copy-from gate_design -as gate gate
equiv_make -blacklist dv/mutants/M18.names gold gate equiv
hierarchy -top equiv

# Structural matching stays out of the top index logic. Matching the two
# sides' muxes there would claim that the indexes agree, which they do not.
select -set differ w:*top_index_gold w:*top_index_gate %u %ci*:-$dff,$dffe,$sdff,$sdffe,$sdffce,$adff,$adffe,$equiv w:*top_index_gold w:*top_index_gate %u %co1 %u w:*result_entry_reg_gold w:*result_entry_reg_gate %u w:*pop_entry_gold %u w:*pop_entry_gate %u %co1 %u
equiv_struct -icells @differ %n
equiv_simple -short

# The held pop entry needs the cycle before, so induction settles m_pop_entry.
# Its step starts from one cycle in which every matched signal agrees. The
# first cycle should be one, since a found entry is picked by its own index,
# but nothing here checks it.
equiv_induct -undef -seq 1
equiv_status -assert
