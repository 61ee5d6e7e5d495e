# Mutant M69 against the design: jrt_hit_list in both copies of
# jrt_hit_list_miter, which starts them in reset, assumes the list's join
# protocol and asserts that every output agrees, with the invariants that make
# the proof inductive. @MUTANT@ is the mutant's copy and @ROOT@ the repository.
[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
tcl @ROOT@/dv/mutants/gate_copy.tcl @MUTANT@/rtl/jrt_hit_list.v jrt_hit_list
read_slang -I @ROOT@/rtl @ROOT@/rtl/jrt_hit_list.v jrt_hit_list_gate.v @ROOT@/dv/mutants/jrt_hit_list_miter.sv --top jrt_hit_list_miter
prep -top jrt_hit_list_miter
