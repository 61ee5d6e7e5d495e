# Consumer half of the M68 proof: jrt_hit_commit with a divide list that gives
# any slot and kind at all while m_valid is low, against jrt_hit_commit with
# the list as it is (dv/mutants/jrt_hit_list_idle.v). The list is read as a
# black box in commit and then replaced by one of the two stand-ins. The
# arithmetic below commit is the same on both sides and kept as black boxes.
read_slang -I rtl rtl/jrt_fp_lzc.v rtl/jrt_fp_cmp.v rtl/jrt_fifo.v rtl/jrt_tri_delay.v rtl/jrt_hit_unpack.v rtl/jrt_hit_ratio.v rtl/jrt_hit_cmp.v rtl/jrt_hit_pick.v rtl/jrt_hit_recip.v rtl/jrt_hit_bound.v rtl/jrt_hit_list.v rtl/jrt_hit_commit.v --top jrt_hit_commit --blackboxed-module jrt_hit_cmp --blackboxed-module jrt_hit_ratio --blackboxed-module jrt_hit_bound --blackboxed-module jrt_fp_cmp --blackboxed-module jrt_hit_list
read_slang -I rtl rtl/jrt_hit_list.v dv/mutants/jrt_hit_list_idle.v --top jrt_hit_list_kept
chtype -set jrt_hit_list_kept jrt_hit_commit/u_list
setparam -unset NUM_SLOTS -unset SLOT_W -unset COUNT_W jrt_hit_commit/u_list
hierarchy -top jrt_hit_commit
proc
flatten
setundef -undriven -expose
prep -top jrt_hit_commit
memory_map
opt_clean
rename jrt_hit_commit gold
design -stash gold_design

read_slang -I rtl rtl/jrt_fp_lzc.v rtl/jrt_fp_cmp.v rtl/jrt_fifo.v rtl/jrt_tri_delay.v rtl/jrt_hit_unpack.v rtl/jrt_hit_ratio.v rtl/jrt_hit_cmp.v rtl/jrt_hit_pick.v rtl/jrt_hit_recip.v rtl/jrt_hit_bound.v rtl/jrt_hit_list.v rtl/jrt_hit_commit.v --top jrt_hit_commit --blackboxed-module jrt_hit_cmp --blackboxed-module jrt_hit_ratio --blackboxed-module jrt_hit_bound --blackboxed-module jrt_fp_cmp --blackboxed-module jrt_hit_list
read_slang -I rtl rtl/jrt_hit_list.v dv/mutants/jrt_hit_list_idle.v --top jrt_hit_list_idle
chtype -set jrt_hit_list_idle jrt_hit_commit/u_list
setparam -unset NUM_SLOTS -unset SLOT_W -unset COUNT_W jrt_hit_commit/u_list
hierarchy -top jrt_hit_commit
proc
flatten
setundef -undriven -expose
prep -top jrt_hit_commit
memory_map
opt_clean
rename jrt_hit_commit gate
design -stash gate_design

# Every signal of the same name is matched except the head as commit sees it
# (dv/mutants/M68.consumer.names), and the free head is an input of both sides
design -copy-from gold_design -as gold gold
design -copy-from gate_design -as gate gate
equiv_make -blacklist dv/mutants/M68.consumer.names gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_status -assert
