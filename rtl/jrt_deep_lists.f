+incdir+rtl
rtl/jrt_fifo.v
rtl/jrt_ready_lists.v
rtl/jrt_deep_lists.v
