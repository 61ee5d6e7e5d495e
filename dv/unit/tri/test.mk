# Triangle pipe: closed meshes, flag rules and bit-exact model comparison

TRI_BUILD := $(BUILD)/tri
TRI_SIM := $(TRI_BUILD)/obj/Vjrt_tri_pipe
TRI_RTL := $(shell sed -n 's/^\(rtl\/.*\.v\)$$/\1/p' rtl/jrt_tri_pipe.f)
TRI_SVA := rtl/sva/jrt_tri_pipe_chk.sv
TRI_TB := dv/unit/tri/tri_tb.cpp
TRI_MODEL := $(wildcard dv/model/jrt_kernels.cpp dv/model/jrt_softfloat.cpp)
TRI_MODEL_FLAG := $(if $(filter 2,$(words $(TRI_MODEL))),-DJRT_HAVE_MODEL,)
TRI_SWEEP_SEEDS ?= 2 3 4 5 6 7 8 9

UNIT_TESTS += test-tri

.PHONY: test-tri test-tri-sweep

test-tri: $(TRI_SIM)
	$(TRI_SIM) +verilator+rand+reset+2 +verilator+seed+1 +seed+1

# More seeds and rays, kept out of CI
test-tri-sweep: $(TRI_SIM)
	@set -e; for seed in $(TRI_SWEEP_SEEDS); do \
	  $(TRI_SIM) +verilator+rand+reset+2 +verilator+seed+$$seed +seed+$$seed +rays+6000; \
	done

$(TRI_SIM): $(TRI_RTL) $(TRI_SVA) $(TRI_TB) $(TRI_MODEL) rtl/jrt_tri_pipe.f rtl/jrt_defs.vh dv/unit/tri/test.mk
	@mkdir -p $(TRI_BUILD)
	verilator --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Irtl --top-module jrt_tri_pipe -GTAG_W=32 -Mdir $(TRI_BUILD)/obj \
	  -CFLAGS "$(SIM_OPT) -ffp-contract=off -I$(abspath dv/model) $(TRI_MODEL_FLAG)" \
	  $(TRI_RTL) $(TRI_SVA) $(abspath $(TRI_TB) $(TRI_MODEL)) >$(TRI_BUILD)/verilate.log
