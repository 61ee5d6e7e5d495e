+incdir+rtl
rtl/jrt_ram_1r1w.v
rtl/jrt_fifo.v
rtl/jrt_node_cache_port.v
rtl/jrt_node_cache_lines.v
rtl/jrt_node_cache_lists.v
rtl/jrt_mshr.v
rtl/jrt_node_cache.v
