+incdir+rtl
rtl/jrt_fp_cmp.v
