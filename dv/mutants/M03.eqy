# Equivalence of mutant M03: jrt_lzc at the width the divider uses (24), run from
# the repository root after `make mutants` has written the mutant's copy
[gold]
read_slang -I rtl rtl/jrt_lzc.v --top jrt_lzc -G WIDTH=24 -G COUNT_W=5
prep -top jrt_lzc

[gate]
read_slang -I rtl build/mutants/M03/src/rtl/jrt_lzc.v --top jrt_lzc -G WIDTH=24 -G COUNT_W=5
prep -top jrt_lzc

[strategy sby]
use sby
depth 1
engine smtbmc bitwuzla
