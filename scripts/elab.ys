# Elaboration check; @TOP@ and @FILELIST@ are filled in by make
read_slang -f @FILELIST@ --top @TOP@ --keep-hierarchy
hierarchy -check -top @TOP@
proc
select -assert-none t:$dlatch t:$adlatch %u t:$dlatchsr %u jrt_clock_gate*/* %d
flatten
opt_clean
check -assert
