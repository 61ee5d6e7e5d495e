+incdir+rtl
rtl/jrt_fp_lzc.v
rtl/jrt_fp_add.v
rtl/jrt_fp_mul.v
rtl/jrt_fp_cmp.v
rtl/jrt_fp_minmax.v
rtl/jrt_box_delay.v
rtl/jrt_box_axis.v
rtl/jrt_box_mul.v
rtl/jrt_box_slab.v
rtl/jrt_box_child.v
rtl/jrt_box_sort.v
rtl/jrt_box_pipe.v
