# Traversal stack: push and pop against a C++ stack model, pop culling, overflow, reset

STACK_DIR := $(BUILD)/stack
STACK_RTL := rtl/jrt_ram_1r1w.v rtl/jrt_fp_cmp.v rtl/jrt_stack.v
STACK_SVA := rtl/sva/jrt_stack_chk.sv

UNIT_TESTS += test-stack

.PHONY: test-stack

$(STACK_DIR)/Vjrt_stack: $(STACK_RTL) $(STACK_SVA) dv/unit/stack/tb_stack.cpp rtl/jrt_defs.vh dv/unit/stack/test.mk
	@mkdir -p $(STACK_DIR)
	verilator --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique \
	  -Irtl --top-module jrt_stack -Mdir $(STACK_DIR) -CFLAGS "-O1 -ffp-contract=off" \
	  $(STACK_RTL) $(STACK_SVA) $(CURDIR)/dv/unit/stack/tb_stack.cpp \
	  -o Vjrt_stack >$(STACK_DIR)/verilate.log

test-stack: $(STACK_DIR)/Vjrt_stack
	$(STACK_DIR)/Vjrt_stack +seed=1 +verilator+rand+reset+2 +verilator+seed+1
