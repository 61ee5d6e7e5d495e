+incdir+rtl
rtl/jrt_ram_sp.v
rtl/jrt_ram_1r1w.v
rtl/jrt_ray_buffer.v
