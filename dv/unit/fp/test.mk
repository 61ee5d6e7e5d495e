# FP32 primitives and the box pipe's bound multiplier against softfloat vectors

BUILD ?= build
PYTHON ?= python3

FP_BUILD := $(BUILD)/fp
FP_RTL := rtl/jrt_fp_lzc.v rtl/jrt_fp_add.v rtl/jrt_fp_mul.v rtl/jrt_fp_cmp.v rtl/jrt_fp_minmax.v \
    rtl/jrt_box_mul.v
FP_SVA := $(wildcard rtl/sva/jrt_fp_*_chk.sv) rtl/sva/jrt_box_mul_chk.sv
FP_TB := dv/unit/fp/fp_tb.sv dv/unit/fp/fp_tb.cpp
FP_SIM := $(FP_BUILD)/obj/Vfp_tb
FP_GEN := dv/unit/fp/gen_vectors.py
FP_COUNT ?= 100000
FP_SWEEP_SEEDS ?= 2 3 4 5 6 7 8 9

UNIT_TESTS += test-fp

.PHONY: test-fp test-fp-sweep

test-fp: $(FP_SIM) $(FP_BUILD)/vectors_1.txt
	$(FP_SIM) +verilator+rand+reset+2 +verilator+seed+1 $(FP_BUILD)/vectors_1.txt

# Longer run over more seeds, kept out of CI
test-fp-sweep: $(FP_SIM)
	@set -e; for seed in $(FP_SWEEP_SEEDS); do \
	  $(PYTHON) $(FP_GEN) --seed $$seed --count 400000 --out $(FP_BUILD)/sweep.txt; \
	  $(FP_SIM) +verilator+rand+reset+2 +verilator+seed+$$seed $(FP_BUILD)/sweep.txt; \
	done

$(FP_BUILD)/vectors_1.txt: $(FP_GEN)
	@mkdir -p $(FP_BUILD)
	$(PYTHON) $(FP_GEN) --seed 1 --count $(FP_COUNT) --out $@

$(FP_SIM): $(FP_RTL) $(FP_SVA) $(FP_TB) rtl/jrt_defs.vh dv/unit/fp/test.mk
	@mkdir -p $(FP_BUILD)
	verilator --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Irtl --top-module fp_tb -Mdir $(FP_BUILD)/obj \
	  -CFLAGS "$(SIM_OPT) -ffp-contract=off" $(FP_RTL) $(FP_SVA) $(FP_TB) >$(FP_BUILD)/verilate.log
