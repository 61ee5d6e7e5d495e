# Traversal stack: push, pop, spill and fill against a C++ stack model and AXI slave model

STACK_DIR := $(BUILD)/stack
STACK_RTL := $(filter %.v,$(shell cat rtl/jrt_stack.f)) rtl/jrt_axi_write.v rtl/jrt_axi_error.v \
  rtl/jrt_axi_master.v
STACK_SVA := rtl/sva/jrt_stack_chk.sv rtl/sva/jrt_spill_chk.sv rtl/sva/jrt_axi_master_chk.sv
STACK_TB := dv/unit/stack/tb_stack.v dv/unit/stack/tb_stack.cpp
DEEP_RTL := rtl/jrt_fifo.v rtl/jrt_ready_lists.v rtl/jrt_deep_lists.v \
  $(filter %.v,$(shell cat rtl/jrt_sched.f))
DEEP_TB := dv/unit/stack/tb_deep.v dv/unit/stack/tb_deep.cpp

UNIT_TESTS += test-stack

.PHONY: test-stack

$(STACK_DIR)/Vtb_stack: $(STACK_RTL) $(STACK_SVA) $(STACK_TB) rtl/jrt_stack.f rtl/jrt_defs.vh \
  dv/unit/stack/test.mk
	@mkdir -p $(STACK_DIR)
	verilator --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique \
	  -Irtl --top-module tb_stack -Mdir $(STACK_DIR) -CFLAGS "$(SIM_OPT) -ffp-contract=off" \
	  $(STACK_RTL) $(STACK_SVA) dv/unit/stack/tb_stack.v $(CURDIR)/dv/unit/stack/tb_stack.cpp \
	  -o Vtb_stack >$(STACK_DIR)/verilate.log

$(STACK_DIR)/deep/Vtb_deep: $(DEEP_RTL) $(DEEP_TB) rtl/sva/jrt_deep_lists_chk.sv rtl/jrt_sched.f \
  rtl/jrt_defs.vh dv/unit/stack/test.mk
	@mkdir -p $(STACK_DIR)/deep
	verilator --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique \
	  -Irtl --top-module tb_deep -Mdir $(STACK_DIR)/deep -CFLAGS "$(SIM_OPT) -ffp-contract=off" \
	  $(DEEP_RTL) rtl/sva/jrt_fifo_chk.sv rtl/sva/jrt_deep_lists_chk.sv dv/unit/stack/tb_deep.v \
	  $(CURDIR)/dv/unit/stack/tb_deep.cpp -o Vtb_deep >$(STACK_DIR)/deep/verilate.log

# test-stack and test-stack-write-order run at once in make test and share the
# model, so it is built under a lock
STACK_LOCKED_BUILD = mkdir -p $(STACK_DIR) && flock $(STACK_DIR)/model.lock $(MAKE) --no-print-directory $(STACK_DIR)/Vtb_stack

test-stack: $(STACK_DIR)/deep/Vtb_deep
	$(STACK_LOCKED_BUILD)
	$(STACK_DIR)/Vtb_stack +seed=1 +verilator+rand+reset+2 +verilator+seed+1
	$(STACK_DIR)/deep/Vtb_deep +seed=1 +verilator+rand+reset+2 +verilator+seed+1

# Staged writes by weighted rotation over contexts, as a case of its own
UNIT_TESTS += test-stack-write-order

.PHONY: test-stack-write-order

test-stack-write-order:
	$(STACK_LOCKED_BUILD)
	$(STACK_DIR)/Vtb_stack +seed=1 +write_order +verilator+rand+reset+2 +verilator+seed+1
