[options]
mode prove

[engines]
smtbmc bitwuzla

[script]
read_slang jrt_mshr.v jrt_mshr_prove.sv --top jrt_mshr_prove
prep -top jrt_mshr_prove
memory_map
opt -fast

[files]
rtl/jrt_defs.vh
rtl/jrt_regs.vh
rtl/jrt_mshr.v
dv/formal/jrt_mshr_prove.sv
