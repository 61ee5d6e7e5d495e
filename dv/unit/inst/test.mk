UNIT_TESTS += test-inst

INST_DIR := $(BUILD)/inst
INST_SRCS := dv/unit/inst/tb_inst.cpp dv/model/jrt_kernels.cpp dv/model/jrt_softfloat.cpp

$(INST_DIR)/Vjrt_inst_xform: $(INST_SRCS) $(wildcard rtl/*.v rtl/sva/*.sv)
	@mkdir -p $(@D)
	verilator --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique \
	  -Irtl --top-module jrt_inst_xform -Mdir $(INST_DIR) \
	  -CFLAGS "$(SIM_OPT) -ffp-contract=off -I$(CURDIR)/dv/model" \
	  -f rtl/jrt_inst_xform.f $(addprefix $(CURDIR)/,$(INST_SRCS)) -o Vjrt_inst_xform

test-inst: $(INST_DIR)/Vjrt_inst_xform
	$(INST_DIR)/Vjrt_inst_xform +seed=1 +count=20000 +verilator+rand+reset+2 +verilator+seed+1
