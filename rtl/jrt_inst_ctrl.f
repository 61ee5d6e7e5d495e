+incdir+rtl
rtl/jrt_fifo.v
rtl/jrt_inst_ctrl.v
