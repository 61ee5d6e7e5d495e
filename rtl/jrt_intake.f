+incdir+rtl
rtl/jrt_fifo.v
rtl/jrt_intake_limit.v
rtl/jrt_intake_pick.v
rtl/jrt_intake_port.v
rtl/jrt_intake.v
