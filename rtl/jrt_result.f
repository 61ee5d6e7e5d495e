+incdir+rtl
rtl/jrt_fifo.v
rtl/jrt_ram_1r1w.v
rtl/jrt_intake_pick.v
rtl/jrt_result.v
