+incdir+rtl
rtl/jrt_intake_pick.v
rtl/jrt_fifo.v
rtl/jrt_resume_ctrl.v
