+incdir+rtl
rtl/jrt_fifo.v
rtl/jrt_fp_lzc.v
rtl/jrt_fp_mul.v
rtl/jrt_setup_pick.v
rtl/jrt_setup_axes.v
rtl/jrt_setup.v
