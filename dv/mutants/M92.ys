# Mutant M92 against the design: jrt_ram_1r1w at each of the eleven sizes the
# design builds (dv/mutants/jrt_ram_1r1w_sizes.v), with the macros kept as
# black boxes. The fault takes the padded branch when the tiles are exactly as
# wide as the data (40x256, 256x256 and 512x512 here), and then the pad is
# empty, so the write data is the same. @MUTANT@ is the mutant's copy of the
# repository.
read_slang -I rtl rtl/fakeregfile_32x46.v rtl/fakeregfile_64x64.v rtl/fakeregfile_128x64.v rtl/jrt_ram_1r1w.v dv/mutants/jrt_ram_1r1w_sizes.v --top jrt_ram_1r1w_sizes --blackboxed-module fakeregfile_32x46 --blackboxed-module fakeregfile_64x64 --blackboxed-module fakeregfile_128x64
prep -flatten -top jrt_ram_1r1w_sizes
memory_map
opt_clean
rename jrt_ram_1r1w_sizes gold
design -stash gold_design

read_slang -I rtl rtl/fakeregfile_32x46.v rtl/fakeregfile_64x64.v rtl/fakeregfile_128x64.v @MUTANT@/rtl/jrt_ram_1r1w.v dv/mutants/jrt_ram_1r1w_sizes.v --top jrt_ram_1r1w_sizes --blackboxed-module fakeregfile_32x46 --blackboxed-module fakeregfile_64x64 --blackboxed-module fakeregfile_128x64
prep -flatten -top jrt_ram_1r1w_sizes
memory_map
opt_clean
rename jrt_ram_1r1w_sizes gate
design -stash gate_design

# The padded and unpadded data wires have different names, so only the ports,
# the registers and the macro connections are matched
design -copy-from gold_design -as gold gold
design -copy-from gate_design -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_status -assert
