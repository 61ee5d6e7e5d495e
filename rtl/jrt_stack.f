+incdir+rtl
rtl/jrt_ram_1r1w.v
rtl/jrt_fp_cmp.v
rtl/jrt_intake_pick.v
rtl/jrt_spill.v
rtl/jrt_stack.v
