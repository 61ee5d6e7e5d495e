+incdir+rtl
rtl/jrt_top.v
