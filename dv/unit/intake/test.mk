# Ray intake unit test

BUILD ?= build

INTAKE_BUILD := $(BUILD)/intake
INTAKE_RTL := rtl/jrt_fifo.v rtl/jrt_intake_limit.v rtl/jrt_intake_pick.v rtl/jrt_intake_port.v rtl/jrt_intake.v
INTAKE_SVA := rtl/sva/jrt_fifo_chk.sv rtl/sva/jrt_intake_chk.sv
INTAKE_TB := dv/unit/intake/intake_tb.cpp
INTAKE_SIM := $(INTAKE_BUILD)/obj/Vjrt_intake

UNIT_TESTS += test-intake

.PHONY: test-intake

test-intake: $(INTAKE_SIM)
	$(INTAKE_SIM) +verilator+rand+reset+2 +verilator+seed+1 +seed=1

$(INTAKE_SIM): $(INTAKE_RTL) $(INTAKE_SVA) $(INTAKE_TB) rtl/jrt_defs.vh sw/include/jrt_regs.h dv/unit/intake/test.mk
	@mkdir -p $(INTAKE_BUILD)
	verilator --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique \
	  -Irtl --top-module jrt_intake -Mdir $(INTAKE_BUILD)/obj \
	  -CFLAGS "$(SIM_OPT) -ffp-contract=off -I$(abspath sw/include)" \
	  $(INTAKE_RTL) $(INTAKE_SVA) $(INTAKE_TB) >$(INTAKE_BUILD)/verilate.log
