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
