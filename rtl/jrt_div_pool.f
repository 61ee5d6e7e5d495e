+incdir+rtl
rtl/jrt_clock_gate.v
rtl/jrt_lzc.v
rtl/jrt_div_unpack.v
rtl/jrt_div_step.v
rtl/jrt_div_round.v
rtl/jrt_div_engine.v
rtl/jrt_div_pool.v
