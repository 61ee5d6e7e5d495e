# Register file and context table unit test

BUILD ?= build

REGS_BUILD := $(BUILD)/regs
REGS_RTL := rtl/jrt_ctx_table.v rtl/jrt_regs.v
REGS_SVA := rtl/sva/jrt_regs_chk.sv
REGS_TB := dv/unit/regs/regs_tb.cpp
REGS_SIM := $(REGS_BUILD)/obj/Vjrt_regs

UNIT_TESTS += test-regs

.PHONY: test-regs

# The header, the RTL defines and the register tables must match the generator's table
test-regs: $(REGS_SIM)
	$(PYTHON) scripts/gen_regs.py --check
	$(REGS_SIM) +verilator+rand+reset+2 +verilator+seed+1 +seed=1

$(REGS_SIM): $(REGS_RTL) $(REGS_SVA) $(REGS_TB) rtl/jrt_defs.vh rtl/jrt_regs.vh sw/include/jrt_regs.h \
    dv/unit/regs/test.mk
	@mkdir -p $(REGS_BUILD)
	verilator --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique \
	  -Irtl --top-module jrt_regs -Mdir $(REGS_BUILD)/obj \
	  -CFLAGS "$(SIM_OPT) -ffp-contract=off -I$(abspath sw/include)" \
	  $(REGS_RTL) $(REGS_SVA) $(REGS_TB) >$(REGS_BUILD)/verilate.log
