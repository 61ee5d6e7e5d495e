UNIT_TESTS += test-setup

SETUP_DIR := $(BUILD)/setup
SETUP_SRCS := dv/unit/setup/tb_setup.cpp dv/model/jrt_kernels.cpp dv/model/jrt_softfloat.cpp

$(SETUP_DIR)/Vtb_setup: $(SETUP_SRCS) dv/unit/setup/tb_setup.v $(wildcard rtl/*.v rtl/sva/*.sv)
	@mkdir -p $(@D)
	verilator --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Irtl -Idv/model --top-module tb_setup -Mdir $(SETUP_DIR) \
	  -CFLAGS "$(SIM_OPT) -ffp-contract=off -I$(CURDIR)/dv/model" \
	  -f rtl/jrt_setup.f -f rtl/jrt_div_pool.f rtl/sva/jrt_fifo_chk.sv \
	  $(wildcard rtl/sva/jrt_setup_chk.sv rtl/sva/jrt_div_pool_chk.sv) \
	  dv/unit/setup/tb_setup.v $(addprefix $(CURDIR)/,$(SETUP_SRCS)) -o Vtb_setup

test-setup: $(SETUP_DIR)/Vtb_setup
	$(SETUP_DIR)/Vtb_setup +seed=1 +count=20000 +verilator+rand+reset+2 +verilator+seed+1

# Setup issue on its own: world and object-space order and the pick hold
UNIT_TESTS += test-setup-ctrl

.PHONY: test-setup-ctrl

SETUP_CTRL_RTL := rtl/jrt_fifo.v rtl/jrt_setup_ctrl.v
SETUP_CTRL_SVA := rtl/sva/jrt_fifo_chk.sv rtl/sva/jrt_setup_ctrl_chk.sv

$(SETUP_DIR)/ctrl/Vjrt_setup_ctrl: $(SETUP_CTRL_RTL) $(SETUP_CTRL_SVA) dv/unit/setup/tb_setup_ctrl.cpp \
  rtl/jrt_defs.vh dv/unit/setup/test.mk
	@mkdir -p $(@D)
	verilator --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique \
	  -Irtl --top-module jrt_setup_ctrl -Mdir $(@D) -CFLAGS "$(SIM_OPT) -ffp-contract=off" \
	  $(SETUP_CTRL_RTL) $(SETUP_CTRL_SVA) $(CURDIR)/dv/unit/setup/tb_setup_ctrl.cpp \
	  -o Vjrt_setup_ctrl >$(@D)/verilate.log

test-setup-ctrl: $(SETUP_DIR)/ctrl/Vjrt_setup_ctrl
	$(SETUP_DIR)/ctrl/Vjrt_setup_ctrl +seed=1 +verilator+rand+reset+2 +verilator+seed+1
