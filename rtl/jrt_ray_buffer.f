+incdir+rtl
rtl/fakeram7_256x256.v
rtl/fakeram_256x64.v
rtl/fakeregfile_32x46.v
rtl/fakeregfile_64x64.v
rtl/fakeregfile_128x64.v
rtl/jrt_ram_sp.v
rtl/jrt_ram_1r1w.v
rtl/jrt_ray_field.v
rtl/jrt_ray_seq.v
rtl/jrt_ray_buffer.v
