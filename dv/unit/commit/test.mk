# Hit commit: exact compare, HIT writes, steps, refreshes and results

COMMIT_BUILD := $(BUILD)/commit
COMMIT_SIM := $(COMMIT_BUILD)/obj/Vjrt_hit_commit
COMMIT_RTL := $(shell sed -n 's/^\(rtl\/.*\.v\)$$/\1/p' rtl/jrt_hit_commit.f)
COMMIT_SVA := rtl/sva/jrt_hit_commit_chk.sv
COMMIT_TB := dv/unit/commit/commit_tb.cpp
COMMIT_MODEL := $(wildcard dv/model/jrt_kernels.cpp dv/model/jrt_softfloat.cpp)
COMMIT_MODEL_FLAG := $(if $(filter 2,$(words $(COMMIT_MODEL))),-DJRT_HAVE_MODEL,)
COMMIT_SWEEP_SEEDS ?= 2 3 4 5 6 7 8 9

UNIT_TESTS += test-commit

.PHONY: test-commit test-commit-sweep

test-commit: $(COMMIT_SIM)
	$(COMMIT_SIM) +verilator+rand+reset+2 +verilator+seed+1 +seed+1

# More seeds and rounds, kept out of CI
test-commit-sweep: $(COMMIT_SIM)
	@set -e; for seed in $(COMMIT_SWEEP_SEEDS); do \
	  $(COMMIT_SIM) +verilator+rand+reset+2 +verilator+seed+$$seed +seed+$$seed +rounds+1000; \
	done

$(COMMIT_SIM): $(COMMIT_RTL) $(COMMIT_SVA) $(COMMIT_TB) $(COMMIT_MODEL) rtl/jrt_hit_commit.f rtl/jrt_defs.vh dv/unit/commit/test.mk
	@mkdir -p $(COMMIT_BUILD)
	verilator --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Irtl --top-module jrt_hit_commit -Mdir $(COMMIT_BUILD)/obj \
	  -CFLAGS "-O1 -ffp-contract=off -I$(abspath dv/model) $(COMMIT_MODEL_FLAG)" \
	  $(COMMIT_RTL) $(COMMIT_SVA) $(abspath $(COMMIT_TB) $(COMMIT_MODEL)) >$(COMMIT_BUILD)/verilate.log
