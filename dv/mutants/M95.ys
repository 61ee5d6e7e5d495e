# Mutant M95 against the design: jrt_ram_sp at the one size the design uses
# (256 words of 256 bits, in the ray buffer's REQ and CAND groups), with the
# macros kept as black boxes. The mutated line is in the decode of a RAM deeper
# than one macro, which this size never elaborates. @MUTANT@ is the mutant's
# copy of the repository.
read_slang -I rtl rtl/fakeram7_256x256.v rtl/fakeram_256x64.v rtl/jrt_ram_sp.v --top jrt_ram_sp --blackboxed-module fakeram7_256x256 --blackboxed-module fakeram_256x64
prep -flatten -top jrt_ram_sp
rename jrt_ram_sp gold
design -stash gold_design

read_slang -I rtl rtl/fakeram7_256x256.v rtl/fakeram_256x64.v @MUTANT@/rtl/jrt_ram_sp.v --top jrt_ram_sp --blackboxed-module fakeram7_256x256 --blackboxed-module fakeram_256x64
prep -flatten -top jrt_ram_sp
rename jrt_ram_sp gate
design -stash gate_design

design -copy-from gold_design -as gold gold
design -copy-from gate_design -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_status -assert
