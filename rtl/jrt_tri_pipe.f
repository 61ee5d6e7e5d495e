+incdir+rtl
rtl/jrt_fp_lzc.v
rtl/jrt_fp_add.v
rtl/jrt_fp_mul.v
rtl/jrt_fp_cmp.v
rtl/jrt_tri_delay.v
rtl/jrt_tri_pipe.v
