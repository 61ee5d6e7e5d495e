# Mutant M03 against the design, in the divider's operand unpack where jrt_lzc
# is used (width 24). @MUTANT@ is the mutant's copy of the repository.
[gold]
read_slang -I rtl rtl/jrt_lzc.v rtl/jrt_div_unpack.v --top jrt_div_unpack
prep -flatten -top jrt_div_unpack

[gate]
read_slang -I rtl @MUTANT@/rtl/jrt_lzc.v rtl/jrt_div_unpack.v --top jrt_div_unpack
prep -flatten -top jrt_div_unpack

# Only the ports are matched, so each output is one combinational partition
# instead of one per internal bit
[match *]
nodefault
gold-match s_*
gold-match m_*

[strategy sat]
use sat
depth 1
