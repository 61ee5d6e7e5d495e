+incdir+rtl
rtl/jrt_ctx_table.v
rtl/jrt_regs.v
