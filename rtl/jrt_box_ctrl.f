+incdir+rtl
rtl/jrt_fifo.v
rtl/jrt_ready_lists.v
rtl/jrt_sched_paths.v
rtl/jrt_box_ctrl.v
