+incdir+rtl
rtl/jrt_counters.v
