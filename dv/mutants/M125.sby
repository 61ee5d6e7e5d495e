# Mutant M125 against the design: jrt_sched inside jrt_sched_started, which
# holds s_ready low in the first cycle after reset, as every instance sees it
# (each s_ready comes from jrt_ready_lists counts, which reset to zero). The
# miter starts in reset and asserts that the outputs of the two copies agree.
# @MUTANT@ is the mutant's copy and @ROOT@ the repository.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I @ROOT@/rtl @ROOT@/rtl/jrt_sched_first.v @ROOT@/rtl/jrt_sched_rotate.v @ROOT@/rtl/jrt_sched_oldest.v @ROOT@/rtl/jrt_sched.v @ROOT@/dv/mutants/jrt_sched_started.v --top jrt_sched_started --no-implicit-memories
prep -flatten -top jrt_sched_started
rename jrt_sched_started gold
design -stash gold_design
read_slang -I @ROOT@/rtl @ROOT@/rtl/jrt_sched_first.v @ROOT@/rtl/jrt_sched_rotate.v @ROOT@/rtl/jrt_sched_oldest.v @MUTANT@/rtl/jrt_sched.v @ROOT@/dv/mutants/jrt_sched_started.v --top jrt_sched_started --no-implicit-memories
prep -flatten -top jrt_sched_started
rename jrt_sched_started gate
design -stash gate_design
design -copy-from gold_design -as gold gold
design -copy-from gate_design -as gate gate
read_verilog -formal @ROOT@/dv/mutants/jrt_sched_miter.sv
prep -top jrt_sched_miter

# Out-of-range part selects give x, which the AIGER writer refuses, so they
# are tied to zero on both sides alike
flatten
techmap
opt -fast
setundef -zero
