+incdir+rtl
rtl/jrt_fp_lzc.v
rtl/jrt_box_mul.v
