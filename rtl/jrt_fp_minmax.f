+incdir+rtl
rtl/jrt_fp_minmax.v
