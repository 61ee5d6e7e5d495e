+incdir+rtl
rtl/fakeregfile_32x46.v
rtl/fakeregfile_64x64.v
rtl/fakeregfile_128x64.v
rtl/jrt_ram_1r1w.v
rtl/jrt_fp_cmp.v
rtl/jrt_intake_pick.v
rtl/jrt_sched_first.v
rtl/jrt_sched_rotate.v
rtl/jrt_stage_limits.v
rtl/jrt_spill.v
rtl/jrt_stack.v
