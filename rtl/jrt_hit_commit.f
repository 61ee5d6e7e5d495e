+incdir+rtl
rtl/jrt_fp_lzc.v
rtl/jrt_fp_cmp.v
rtl/jrt_fifo.v
rtl/jrt_tri_delay.v
rtl/jrt_hit_unpack.v
rtl/jrt_hit_ratio.v
rtl/jrt_hit_cmp.v
rtl/jrt_hit_pick.v
rtl/jrt_hit_recip.v
rtl/jrt_hit_bound.v
rtl/jrt_hit_list.v
rtl/jrt_hit_commit.v
