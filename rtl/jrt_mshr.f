+incdir+rtl
rtl/jrt_mshr.v
