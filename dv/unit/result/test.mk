# Result ports unit test

BUILD ?= build

RESULT_BUILD := $(BUILD)/result
RESULT_RTL := rtl/jrt_fifo.v rtl/jrt_ram_1r1w.v rtl/jrt_intake_pick.v rtl/jrt_result.v
RESULT_SVA := rtl/sva/jrt_fifo_chk.sv rtl/sva/jrt_result_chk.sv
RESULT_TB := dv/unit/result/result_tb.cpp
RESULT_SIM := $(RESULT_BUILD)/obj/Vjrt_result

UNIT_TESTS += test-result

.PHONY: test-result

test-result: $(RESULT_SIM)
	$(RESULT_SIM) +verilator+rand+reset+2 +verilator+seed+1 +seed=1

$(RESULT_SIM): $(RESULT_RTL) $(RESULT_SVA) $(RESULT_TB) rtl/jrt_defs.vh sw/include/jrt_regs.h dv/unit/result/test.mk
	@mkdir -p $(RESULT_BUILD)
	verilator --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique \
	  -Irtl --top-module jrt_result -Mdir $(RESULT_BUILD)/obj \
	  -CFLAGS "$(SIM_OPT) -ffp-contract=off -I$(abspath sw/include)" \
	  $(RESULT_RTL) $(RESULT_SVA) $(RESULT_TB) >$(RESULT_BUILD)/verilate.log
