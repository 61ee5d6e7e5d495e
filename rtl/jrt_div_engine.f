+incdir+rtl
rtl/jrt_clock_gate.v
rtl/jrt_lzc.v
rtl/jrt_div_unpack.v
rtl/jrt_div_high.v
rtl/jrt_div_low.v
rtl/jrt_div_round.v
rtl/jrt_div_engine.v
