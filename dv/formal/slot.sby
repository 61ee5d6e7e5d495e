[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang jrt_fifo.v jrt_ready_lists.v jrt_ready_lists_prove.sv --top jrt_ready_lists_prove
prep -top jrt_ready_lists_prove
memory_map
opt -fast

[files]
rtl/jrt_defs.vh
rtl/jrt_regs.vh
rtl/jrt_fifo.v
rtl/jrt_ready_lists.v
dv/formal/jrt_ready_lists_prove.sv
