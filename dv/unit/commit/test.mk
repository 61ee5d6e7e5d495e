# Hit commit: exact compare, HIT writes, steps, refreshes and results, and the culling bound

COMMIT_BUILD := $(BUILD)/commit
COMMIT_SIM := $(COMMIT_BUILD)/obj/Vjrt_hit_commit
COMMIT_RTL := $(shell sed -n 's/^\(rtl\/.*\.v\)$$/\1/p' rtl/jrt_hit_commit.f)
COMMIT_SVA := rtl/sva/jrt_hit_commit_chk.sv
COMMIT_TB := dv/unit/commit/commit_tb.cpp
COMMIT_MODEL := $(wildcard dv/model/jrt_kernels.cpp dv/model/jrt_softfloat.cpp)
COMMIT_MODEL_FLAG := $(if $(filter 2,$(words $(COMMIT_MODEL))),-DJRT_HAVE_MODEL,)
COMMIT_SWEEP_SEEDS ?= 2 3 4 5 6 7 8 9
BOUND_SIM := $(COMMIT_BUILD)/bound/Vjrt_hit_bound
BOUND_RTL := rtl/jrt_hit_unpack.v rtl/jrt_fp_lzc.v rtl/jrt_hit_recip.v rtl/jrt_hit_bound.v
BOUND_TB := dv/unit/commit/bound_tb.cpp
RATIO_SIM := $(COMMIT_BUILD)/ratio/Vjrt_hit_ratio
RATIO_RTL := rtl/jrt_hit_unpack.v rtl/jrt_fp_lzc.v rtl/jrt_hit_ratio.v
RATIO_TB := dv/unit/commit/ratio_tb.cpp

UNIT_TESTS += test-commit

.PHONY: test-commit test-commit-sweep

# test-commit and test-commit-bounds run at once in make test and share the
# model, so it is built under a lock
COMMIT_LOCKED_BUILD = mkdir -p $(COMMIT_BUILD) && flock $(COMMIT_BUILD)/model.lock $(MAKE) --no-print-directory $(COMMIT_SIM)

test-commit: $(BOUND_SIM) $(RATIO_SIM)
	$(COMMIT_LOCKED_BUILD)
	$(BOUND_SIM) +seed+1 +pairs+1000000
	$(RATIO_SIM) +seed+1 +pairs+200000
	$(COMMIT_SIM) +verilator+rand+reset+2 +verilator+seed+1 +seed+1

# The same run with the 511-cycle bounds of the divide list and of a resume's turn asserted
UNIT_TESTS += test-commit-bounds

.PHONY: test-commit-bounds

test-commit-bounds:
	$(COMMIT_LOCKED_BUILD)
	$(COMMIT_SIM) +verilator+rand+reset+2 +verilator+seed+1 +seed+$(or $(SEED),1) +stated_bounds

# More seeds and rounds, kept out of CI
test-commit-sweep: $(COMMIT_SIM) $(BOUND_SIM) $(RATIO_SIM)
	@set -e; for seed in $(COMMIT_SWEEP_SEEDS); do \
	  $(BOUND_SIM) +seed+$$seed +pairs+4000000; \
	  $(RATIO_SIM) +seed+$$seed +pairs+2000000; \
	  $(COMMIT_SIM) +verilator+rand+reset+2 +verilator+seed+$$seed +seed+$$seed +rounds+1000; \
	done

$(COMMIT_SIM): $(COMMIT_RTL) $(COMMIT_SVA) $(COMMIT_TB) dv/unit/commit/cull_bound.h $(COMMIT_MODEL) rtl/jrt_hit_commit.f rtl/jrt_defs.vh dv/unit/commit/test.mk
	@mkdir -p $(COMMIT_BUILD)
	verilator --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Irtl --top-module jrt_hit_commit -Mdir $(COMMIT_BUILD)/obj \
	  -CFLAGS "$(SIM_OPT) -ffp-contract=off -I$(abspath dv/model) -I$(abspath dv/unit/commit) $(COMMIT_MODEL_FLAG)" \
	  $(COMMIT_RTL) $(COMMIT_SVA) $(abspath $(COMMIT_TB) $(COMMIT_MODEL)) >$(COMMIT_BUILD)/verilate.log

$(BOUND_SIM): $(BOUND_RTL) $(BOUND_TB) dv/unit/commit/cull_bound.h rtl/jrt_defs.vh dv/unit/commit/test.mk
	@mkdir -p $(COMMIT_BUILD)
	verilator --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Irtl --top-module jrt_hit_bound -GPASS_W=32 -Mdir $(COMMIT_BUILD)/bound \
	  -CFLAGS "-O2 -I$(abspath dv/unit/commit)" -LDFLAGS "-lgmpxx -lgmp" \
	  $(BOUND_RTL) $(abspath $(BOUND_TB)) >$(COMMIT_BUILD)/bound_verilate.log

$(RATIO_SIM): $(RATIO_RTL) $(RATIO_TB) rtl/jrt_defs.vh dv/unit/commit/test.mk
	@mkdir -p $(COMMIT_BUILD)
	verilator --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Irtl --top-module jrt_hit_ratio -Mdir $(COMMIT_BUILD)/ratio \
	  -CFLAGS "-O2" -LDFLAGS "-lgmpxx -lgmp" \
	  $(RATIO_RTL) $(abspath $(RATIO_TB)) >$(COMMIT_BUILD)/ratio_verilate.log

# Turn taking of results and the end queue in jrt_finish_ctrl
FINISH_SIM := $(COMMIT_BUILD)/finish/Vtb_finish
FINISH_RTL := $(shell sed -n 's/^\(rtl\/.*\.v\)$$/\1/p' rtl/jrt_finish_ctrl.f)

UNIT_TESTS += test-finish

.PHONY: test-finish

test-finish: $(FINISH_SIM)
	$(FINISH_SIM) +verilator+rand+reset+2 +verilator+seed+1

$(FINISH_SIM): $(FINISH_RTL) dv/unit/commit/tb_finish.sv rtl/jrt_defs.vh rtl/jrt_finish_ctrl.f dv/unit/commit/test.mk
	@mkdir -p $(COMMIT_BUILD)
	verilator --binary --timing -j 2 --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Irtl --top-module tb_finish -Mdir $(COMMIT_BUILD)/finish $(if $(SIM_OPT),-CFLAGS "$(SIM_OPT)") \
	  $(FINISH_RTL) rtl/sva/jrt_finish_ctrl_chk.sv rtl/sva/jrt_slot_queue_chk.sv \
	  dv/unit/commit/tb_finish.sv >$(COMMIT_BUILD)/finish_verilate.log

# Result round robin of jrt_hit_pick against its own loop
PICK_SIM := $(COMMIT_BUILD)/pick/Vtb_pick

UNIT_TESTS += test-pick

.PHONY: test-pick

test-pick: $(PICK_SIM)
	$(PICK_SIM) +verilator+rand+reset+2 +verilator+seed+1

$(PICK_SIM): rtl/jrt_hit_pick.v dv/unit/commit/tb_pick.sv dv/unit/commit/test.mk
	@mkdir -p $(COMMIT_BUILD)
	verilator --binary --timing -j 2 --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Irtl --top-module tb_pick -Mdir $(COMMIT_BUILD)/pick $(if $(SIM_OPT),-CFLAGS "$(SIM_OPT)") \
	  rtl/jrt_hit_pick.v dv/unit/commit/tb_pick.sv >$(COMMIT_BUILD)/pick_verilate.log
