# Box test pipeline against exact arithmetic and the reference model

BUILD ?= build

BOX_BUILD := $(BUILD)/box
BOX_RTL := $(filter-out +incdir+%,$(shell cat rtl/jrt_box_pipe.f))
BOX_SVA := rtl/sva/jrt_box_pipe_chk.sv
BOX_TB := dv/unit/box/box_tb.cpp
BOX_MODEL := $(wildcard dv/model/jrt_kernels.cpp dv/model/jrt_softfloat.cpp)
BOX_SIM := $(BOX_BUILD)/obj/Vjrt_box_pipe
BOX_CASES ?= 100000
BOX_SWEEP_CASES ?= 1000000

UNIT_TESTS += test-box

.PHONY: test-box test-box-sweep

test-box: $(BOX_SIM)
	$(BOX_SIM) +verilator+rand+reset+2 +verilator+seed+5 +cases=$(BOX_CASES)

# Longer random run, kept out of CI
test-box-sweep: $(BOX_SIM)
	$(BOX_SIM) +verilator+rand+reset+2 +verilator+seed+6 +cases=$(BOX_SWEEP_CASES)

$(BOX_SIM): $(BOX_RTL) $(BOX_SVA) $(BOX_TB) $(BOX_MODEL) dv/model/jrt_kernels.h rtl/jrt_defs.vh \
    rtl/jrt_box_pipe.f dv/unit/box/test.mk
	@mkdir -p $(BOX_BUILD)
	verilator --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Irtl -Idv/model --top-module jrt_box_pipe -Mdir $(BOX_BUILD)/obj \
	  -CFLAGS "$(SIM_OPT) -ffp-contract=off -I$(CURDIR)/dv/model" -LDFLAGS "-lgmpxx -lgmp" \
	  $(BOX_RTL) $(BOX_SVA) $(BOX_TB) $(addprefix $(CURDIR)/,$(BOX_MODEL)) >$(BOX_BUILD)/verilate.log
