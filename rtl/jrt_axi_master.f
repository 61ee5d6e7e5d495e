+incdir+rtl
rtl/jrt_ram_1r1w.v
rtl/jrt_axi_write.v
rtl/jrt_axi_error.v
rtl/jrt_axi_master.v
