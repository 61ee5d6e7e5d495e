# Top-level testbench and the AXI memory model self-test

BUILD ?= build

HARNESS_BUILD := $(BUILD)/harness
HARNESS_CXX ?= g++
HARNESS_FLAGS := -O2 -std=c++17 -Wall -Wextra -Werror -ffp-contract=off -Idv/model -Idv/scene -Idv/tb
HARNESS_MODEL := dv/model/jrt_softfloat.cpp dv/model/jrt_kernels.cpp dv/model/jrt_model.cpp
HARNESS_HDRS := $(wildcard dv/model/*.h dv/scene/*.h dv/tb/*.h)

UNIT_TESTS += test-axi-model

.PHONY: test-axi-model

$(HARNESS_BUILD)/axi_mem_test: $(HARNESS_MODEL) dv/tb/jrt_axi_mem.cpp dv/tb/jrt_axi_mem_test.cpp $(HARNESS_HDRS) dv/tb/test.mk
	@mkdir -p $(HARNESS_BUILD)
	$(HARNESS_CXX) $(HARNESS_FLAGS) $(HARNESS_MODEL) dv/tb/jrt_axi_mem.cpp dv/tb/jrt_axi_mem_test.cpp -o $@

test-axi-model: $(HARNESS_BUILD)/axi_mem_test
	$(HARNESS_BUILD)/axi_mem_test 1

# Top level: the filelist gives the RTL, and every unit in it brings its bound checker.
# The wait checker is bound to jrt_top itself.
TOP_RTL := $(filter %.v,$(shell cat rtl/jrt_top.f))
TOP_SVA := $(wildcard $(patsubst rtl/%.v,rtl/sva/%_chk.sv,$(TOP_RTL)))
TOP_SVA += rtl/sva/jrt_wait_chk.sv
TOP_TB := dv/tb/jrt_bench.cpp dv/tb/jrt_top_tests.cpp dv/tb/jrt_measure.cpp dv/tb/jrt_top_main.cpp dv/tb/jrt_axi_mem.cpp
TOP_TB += dv/tb/jrt_top_spill_tests.cpp
TOP_TB += dv/tb/jrt_top_deep_tests.cpp
TOP_TB += dv/tb/jrt_top_setup_tests.cpp
TOP_TB += dv/tb/jrt_top_stage_tests.cpp
TOP_TB += dv/tb/jrt_top_held_tests.cpp
TOP_LIB := $(HARNESS_MODEL) dv/scene/jrt_scene.cpp
TOP_SIM := $(HARNESS_BUILD)/obj/Vjrt_top
# SEED=<n> runs a single target on another seed, for example a sweep seed
TOP_RUN := $(TOP_SIM) +verilator+rand+reset+2 +verilator+seed+1 $(if $(SEED),+seed=$(SEED))
TOP_BUILD := flock $(HARNESS_BUILD)/top.lock $(MAKE) --no-print-directory $(TOP_SIM)

UNIT_TESTS += test-top test-top-stack test-top-stack-brief test-top-capreset test-top-deepshare test-top-instmask

TOP_TESTS := random watertight axis origins admission backpressure errors reset registers drain resume stack stack-brief capreset deepshare counters \
    overflow spillwait drainpark slverr bvherror deepreset resumedrop stopsweep instmask capzero instburst outstanding \
    drainweight capzero-deep enable-share resume-all result-stall guessed-resume resume-burst deep-room-one \
    deep-room-wait

# Tests of the wait order that run with the stated bounds on in CI as well as in the sweep
TOP_BOUNDS_TESTS := capzero-deep enable-share resume-all result-stall guessed-resume deep-room-one

TOP_TESTS += spill-backpressure spill-backpressure-two spill-order fill-turn

.PHONY: test-top $(addprefix test-top-,$(TOP_TESTS))

$(TOP_SIM): $(TOP_RTL) $(TOP_SVA) $(TOP_TB) $(TOP_LIB) $(HARNESS_HDRS) rtl/jrt_defs.vh rtl/jrt_top.f \
    sw/include/jrt_regs.h dv/tb/test.mk
	@mkdir -p $(HARNESS_BUILD)
	verilator --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique -Wno-fatal \
	  -Irtl --top-module jrt_top -Mdir $(HARNESS_BUILD)/obj \
	  -CFLAGS "$(SIM_OPT) -std=c++17 -ffp-contract=off -I$(CURDIR)/dv/model -I$(CURDIR)/dv/scene -I$(CURDIR)/dv/tb -I$(CURDIR)/sw/include" \
	  $(TOP_RTL) $(TOP_SVA) $(addprefix $(CURDIR)/,$(TOP_TB) $(TOP_LIB)) >$(HARNESS_BUILD)/verilate.log

# Short version of every top-level test. Several of these targets run at once
# in make test, so the model is built under a lock.
test-top:
	@mkdir -p $(HARNESS_BUILD)
	$(TOP_BUILD)
	$(TOP_RUN) +test=all +short

$(addprefix test-top-,$(TOP_TESTS)): test-top-%:
	@mkdir -p $(HARNESS_BUILD)
	$(TOP_BUILD)
	$(TOP_RUN) +test=$* $(if $(filter $*,$(TOP_BOUNDS_TESTS)),+stated_bounds)

# The short resume test on seed 104, where every hit is non-opaque and parks
UNIT_TESTS += test-top-resume-wait

.PHONY: test-top-resume-wait

test-top-resume-wait:
	@mkdir -p $(HARNESS_BUILD)
	$(TOP_BUILD)
	$(TOP_RUN) +test=resume +short +seed=104

# The short suite with the leaf line-queue pause asserted
UNIT_TESTS += test-top-bounds

.PHONY: test-top-bounds

test-top-bounds:
	@mkdir -p $(HARNESS_BUILD)
	$(TOP_BUILD)
	$(TOP_RUN) +test=all +short +stated_bounds

# The short stack and drain tests on seeds whose deep box waits once passed the
# bound, and the deep-share test on a seed whose stack fills take over 20
# cycles to land
UNIT_TESTS += test-top-stack-wait test-top-drain-wait test-top-stack-deepwait test-top-deepshare-landing

.PHONY: test-top-stack-wait test-top-drain-wait test-top-stack-deepwait test-top-deepshare-landing

test-top-stack-wait:
	@mkdir -p $(HARNESS_BUILD)
	$(TOP_BUILD)
	$(TOP_RUN) +test=stack-brief +seed=108

test-top-drain-wait:
	@mkdir -p $(HARNESS_BUILD)
	$(TOP_BUILD)
	$(TOP_RUN) +test=drain +short +seed=107

test-top-stack-deepwait:
	@mkdir -p $(HARNESS_BUILD)
	$(TOP_BUILD)
	$(TOP_RUN) +test=stack-brief +seed=110

test-top-deepshare-landing:
	@mkdir -p $(HARNESS_BUILD)
	$(TOP_BUILD)
	$(TOP_RUN) +test=deepshare +seed=101

# The counters test on seed 37, whose second round at escalation ages of 12
# holds the instance queue full close to the instance step pause
UNIT_TESTS += test-top-counters-pause

.PHONY: test-top-counters-pause

test-top-counters-pause:
	@mkdir -p $(HARNESS_BUILD)
	$(TOP_BUILD)
	$(TOP_RUN) +test=counters +seed=37

# The deep-reset test with the stated bounds on a seed where context 0's writes
# take 300 to 400 cycles and its deep rays once paused past 26 cycles,
# and the long stack test on a seed where a deep head is kept out by reserved
# staging close to 26 cycles
UNIT_TESTS += test-top-deep-pause test-top-staging-pause

.PHONY: test-top-deep-pause test-top-staging-pause

test-top-staging-pause:
	@mkdir -p $(HARNESS_BUILD)
	$(TOP_BUILD)
	$(TOP_RUN) +test=stack +long +seed=104

test-top-deep-pause:
	@mkdir -p $(HARNESS_BUILD)
	$(TOP_BUILD)
	$(TOP_RUN) +test=deepreset +stated_bounds +seed=102

# The admission test on a seed where context 1, running alone, ran past the
# watchdog while its flood still had slow memory
UNIT_TESTS += test-top-admission-hang

.PHONY: test-top-admission-hang

test-top-admission-hang:
	@mkdir -p $(HARNESS_BUILD)
	$(TOP_BUILD)
	$(TOP_RUN) +test=admission +seed=108

# The exact AXI_OUTSTANDING compare and the drain and weight decrease at 210 slots
UNIT_TESTS += test-top-outstanding test-top-drainweight

# The staging pool at a cap of zero and at an enable, every held slot resumed at once,
# a stalled result port, guessed resume handles and sixteen contexts of deep rays on
# saturated ports with slow reads, each with the stated bounds on
UNIT_TESTS += $(addprefix test-top-,$(TOP_BOUNDS_TESTS))

# The deep room load judged on the wait bound alone, without the stated bounds
UNIT_TESTS += test-top-deep-room-wait

# Every held slot parked and all 224 resumes released together at weights 15 and 1
UNIT_TESTS += test-top-resume-burst

# Spilled blocks checked against the model's stacks under AW and W backpressure, with
# one context and with two, and the order of each ray's blocks with slow write responses
UNIT_TESTS += test-top-spill-backpressure test-top-spill-backpressure-two test-top-spill-order

# The AXI master's turns with spills, fills and cache misses on one slow read address channel
UNIT_TESTS += test-top-fill-turn

# Target measurements on saturated cores, kept out of CI, and the share and isolation
# tests of CI. They run on the same model as the top-level tests.
# CASE=<n> runs one case of measure-fairness or measure-wait
MEASURE_RUN := $(TOP_RUN) $(if $(CASE),+case=$(CASE))

UNIT_TESTS += test-top-share test-top-isolation test-top-saturated test-top-fair-sixteen test-top-fair-sixteen-small

.PHONY: measure-fairness measure-isolation measure-wait measure-throughput test-top-share test-top-isolation \
    test-top-saturated measure-parked measure-instances measure-isolation-missing test-top-fair-sixteen \
    test-top-fair-sixteen-small measure-fairness-sixteen

# The wait checker counts violations instead of stopping, so every measurement
# prints its own figure and the wait checker's lines
measure-fairness measure-isolation measure-throughput: measure-%:
	@mkdir -p $(HARNESS_BUILD)
	$(TOP_BUILD)
	$(MEASURE_RUN) +test=$* +wait_report_only

measure-wait measure-parked measure-instances: measure-%:
	@mkdir -p $(HARNESS_BUILD)
	$(TOP_BUILD)
	$(MEASURE_RUN) +test=$* +wait_report_only

measure-isolation-missing:
	@mkdir -p $(HARNESS_BUILD)
	$(TOP_BUILD)
	$(MEASURE_RUN) +test=isolation +missing_only +wait_report_only

# Short runs of the parked and instance measurements with the wait checker asserting
UNIT_TESTS += test-top-parked test-top-instances

.PHONY: test-top-parked test-top-instances

test-top-parked test-top-instances: test-top-%:
	@mkdir -p $(HARNESS_BUILD)
	$(TOP_BUILD)
	$(MEASURE_RUN) +test=$* +short

test-top-share test-top-isolation test-top-saturated: test-top-%:
	@mkdir -p $(HARNESS_BUILD)
	$(TOP_BUILD)
	$(MEASURE_RUN) +test=$(if $(filter isolation,$*),isolation-smoke,$*)

# Sixteen contexts at weights 1 to 15 and 15 on layered scenes of larger triangles,
# with rays from a small patch far above, on seed 1214, and the same load on the
# small triangles of the other layered scenes
test-top-fair-sixteen test-top-fair-sixteen-small: test-top-%:
	@mkdir -p $(HARNESS_BUILD)
	$(TOP_BUILD)
	$(TOP_RUN) +test=$*

# The same load on every seed of SEEDS, eight windows each, TEST_JOBS runs at a time.
# Each seed prints one line, and a seed without one has no figure and fails the run.
FAIR_SIXTEEN_DIR := $(BUILD)/fairness-sixteen
measure-fairness-sixteen: SEEDS ?= $(shell seq 1201 1224)

measure-fairness-sixteen:
	@mkdir -p $(HARNESS_BUILD) $(FAIR_SIXTEEN_DIR)
	$(TOP_BUILD)
	@for s in $(SEEDS); do rm -f $(FAIR_SIXTEEN_DIR)/$$s.log $(FAIR_SIXTEEN_DIR)/$$s.rc; done
	@printf '%s\n' $(SEEDS) | xargs -P $(TEST_JOBS) -I{} sh -c '$(TOP_SIM) +verilator+rand+reset+2 +verilator+seed+1 \
	  +test=fairness-sixteen +seed={} +wait_report_only > $(FAIR_SIXTEEN_DIR)/{}.log 2>&1; echo $$? > $(FAIR_SIXTEEN_DIR)/{}.rc'
	@for s in $(SEEDS); do \
	  line=$$(grep "^measure-fairness-sixteen: seed $$s, " $(FAIR_SIXTEEN_DIR)/$$s.log 2>/dev/null | tail -1); \
	  rc=$$(cat $(FAIR_SIXTEEN_DIR)/$$s.rc 2>/dev/null); \
	  case "$$line" in \
	    *": PASS") [ "$$rc" = 0 ] || line="measure-fairness-sixteen: seed $$s, no figure, exit code $$rc after a PASS line";; \
	    *": MISS") ;; \
	    *) line="measure-fairness-sixteen: seed $$s, no figure, exit code $${rc:-missing}";; \
	  esac; \
	  echo "$$line"; \
	done | tee $(FAIR_SIXTEEN_DIR)/summary.txt
	@awk '{ seeds++ } /: (PASS|MISS)$$/ { figures++; \
	    match($$0, /worst window [0-9.]+%/); d = substr($$0, RSTART + 13, RLENGTH - 14) + 0; \
	    match($$0, /seed [0-9]+/); seed = substr($$0, RSTART, RLENGTH); \
	    match($$0, /window [0-9]+, context [0-9]+, weight [0-9]+/); at = substr($$0, RSTART, RLENGTH); \
	    if (d >= worst) { worst = d; where = seed ", " at }; \
	    match($$0, /[0-9]+ of [0-9]+ windows within/); split(substr($$0, RSTART, RLENGTH), v, " "); \
	    within += v[1]; windows += v[3]; if ($$0 ~ /PASS$$/) met++ } \
	  END { pass = seeds > 0 && met == seeds; \
	    text = figures ? sprintf("%.2f%% (%s)", worst, where) : "not measured"; \
	    printf "measure-fairness-sixteen: worst window %s over %d seeds, %d of %d seeds and %d of %d windows " \
	      "within 5%% (target within 5%%), %d seeds without a figure, make measure-fairness-sixteen: %s\n", \
	      text, seeds, met, seeds, within, windows, seeds - figures, pass ? "PASS" : "MISS"; \
	    exit pass ? 0 : 1 }' $(FAIR_SIXTEEN_DIR)/summary.txt

# Every top-level test in its long form (+long) on seeds 101 to 130 with the stated
# bounds on, outside CI. One line per seed and test gives the verdict, the largest wait
# that the wait checker printed and the first failure. A run goes on past a failed
# assertion so that its whole wait figure is printed, and any assertion error fails it.
# SWEEP_SEEDS and SWEEP_TESTS narrow the run. The tests of SWEEP_FIRST, which have
# come closest to the wait bounds, run on every seed before the others start.
SWEEP_SEEDS ?= $(shell seq 101 130)
SWEEP_TESTS ?= $(TOP_TESTS) share saturated fair-sixteen fair-sixteen-small isolation-smoke parked instances $(SETUP_TESTS) $(STAGE_TESTS) \
    $(HELD_TESTS)
SWEEP_FIRST ?= stack stack-brief drain resume instances parked deepshare instmask drainweight backpressure outstanding
SWEEP_TIMEOUT ?= 3600
SWEEP_DIR := $(BUILD)/sweep

.PHONY: test-top-sweep

# The old logs go first, so a run that leaves no exit code fails instead of
# being judged by an earlier sweep's result
test-top-sweep:
	@mkdir -p $(HARNESS_BUILD) $(SWEEP_DIR)
	$(TOP_BUILD)
	@for s in $(SWEEP_SEEDS); do for t in $(SWEEP_TESTS); do rm -f $(SWEEP_DIR)/$$t-$$s.log $(SWEEP_DIR)/$$t-$$s.rc; done; done
	@{ for s in $(SWEEP_SEEDS); do for t in $(filter $(SWEEP_FIRST),$(SWEEP_TESTS)); do echo "$$s $$t"; done; done; \
	  for s in $(SWEEP_SEEDS); do for t in $(filter-out $(SWEEP_FIRST),$(SWEEP_TESTS)); do echo "$$s $$t"; done; done; } | \
	  xargs -P $(TEST_JOBS) -L 1 sh -c 'timeout $(SWEEP_TIMEOUT) $(TOP_SIM) +verilator+rand+reset+2 +verilator+seed+1 +test=$$1 \
	    +seed=$$0 +long +stated_bounds +verilator+error+limit+1000000 > $(SWEEP_DIR)/$$1-$$0.log 2>&1; \
	    echo $$? > $(SWEEP_DIR)/$$1-$$0.rc'
	@for s in $(SWEEP_SEEDS); do for t in $(SWEEP_TESTS); do \
	  log=$(SWEEP_DIR)/$$t-$$s.log; rc=$$(cat $(SWEEP_DIR)/$$t-$$s.rc 2>/dev/null); \
	  wait=$$(sed -n 's/.*wait-check: list=[a-z]* max=\([0-9]*\).*/\1/p; s/.*wait-check: path=[a-z-]* max=\([0-9]*\).*/\1/p; \
	    s/.*waited \([0-9]*\) cycles.*/\1/p' $$log 2>/dev/null | sort -n | tail -1); \
	  checks=$$(grep -o "Assertion failed in [^:]*" $$log 2>/dev/null | sed 's/.*\.//' | sort -u | tr '\n' ' ' | sed 's/ $$//'); \
	  first=$$(grep -m1 -E "^  FAIL|WATCHDOG|%Error: [^j]|^unknown (test|measurement)" $$log 2>/dev/null | sed 's/^ *//' | cut -c1-160); \
	  [ -n "$$first" ] || first=$$(grep -m1 "Assertion failed in" $$log 2>/dev/null | sed 's/.*Assertion failed in [^:]*: //' | cut -c1-160); \
	  case "$$rc" in \
	    "") first="the run did not start or left no exit code";; \
	    126|127) first="the simulator could not start (exit code $$rc)";; \
	    124) first="timed out after $(SWEEP_TIMEOUT) s$${first:+, $$first}";; \
	    0) [ -n "$$wait" ] || first="$${first:-the wait checker printed no figure}";; \
	    *) counts=$$(grep -E ': [0-9]+ passed, [0-9]+ failed' $$log 2>/dev/null | tail -1); \
	      [ -n "$$first$$checks" ] || first="exit code $$rc$${counts:+, $$counts}";; \
	  esac; \
	  verdict=FAIL; [ "$$rc" = 0 ] && [ -z "$$first$$checks" ] && verdict=PASS; \
	  echo "sweep: seed $$s $$t $$verdict, largest wait $${wait:-not printed}$${checks:+, assertions failed: $$checks}$${first:+, first failure: $$first}"; \
	done; done | tee $(SWEEP_DIR)/summary.txt; \
	pass=$$(grep -c "^sweep: seed [0-9]* [^ ]* PASS, " $(SWEEP_DIR)/summary.txt); \
	fail=$$(grep -c "^sweep: seed [0-9]* [^ ]* FAIL, " $(SWEEP_DIR)/summary.txt); \
	echo "test-top-sweep: $$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ] && [ $$pass -gt 0 ]

# Deep chains at a staging limit of one block, with one and with twelve contexts, and
# stack fills that need their landing gap, each with the stated bounds on
DEEP_TESTS := staging-one staging-twelve landing-gap

UNIT_TESTS += $(addprefix test-top-,$(DEEP_TESTS))

.PHONY: $(addprefix test-top-,$(DEEP_TESTS))

$(addprefix test-top-,$(DEEP_TESTS)): test-top-%:
	@mkdir -p $(HARNESS_BUILD)
	$(TOP_BUILD)
	$(TOP_RUN) +test=$* +stated_bounds

# The setup family and the instance path at the worst loads of the wait budget:
# two instances per ray at weights 1 and 15 and at sixteen contexts, object-space
# rays that make world setup escalate, held records at a full instance queue,
# short escalation ages and weight changes, each with the stated bounds on
SETUP_TESTS := inst-pair inst-ramp inst-escalate inst-anyhit inst-held inst-short inst-short-setup inst-short-pair inst-age-one inst-weights

UNIT_TESTS += $(addprefix test-top-,$(SETUP_TESTS))

.PHONY: $(addprefix test-top-,$(SETUP_TESTS))

$(addprefix test-top-,$(SETUP_TESTS)): test-top-%:
	@mkdir -p $(HARNESS_BUILD)
	$(TOP_BUILD)
	$(TOP_RUN) +test=$* +stated_bounds

# Deep rays under the worst staging loads, with spill data checked against the model and
# the stated bounds on: weight sets with a one-block context, sixteen cold contexts, fills
# under pushes, chained reissues, mid-run changes, a lowered weight and caps of one
STAGE_TESTS := stage-weights stage-cold stage-landing stage-reissue stage-change stage-lower stage-capone

UNIT_TESTS += $(addprefix test-top-,$(STAGE_TESTS))

.PHONY: $(addprefix test-top-,$(STAGE_TESTS))

$(addprefix test-top-,$(STAGE_TESTS)): test-top-%:
	@mkdir -p $(HARNESS_BUILD)
	$(TOP_BUILD)
	$(TOP_RUN) +test=$* +stated_bounds

# One weight-1 context alone on a chain of five instances of one BLAS, the same on a
# deeper chain with slower reads, and a drawn mix of contexts beside a weight-1
# instanced one, all on saturated ports at the reset ages and quotas. The stated
# bounds stay off, since these loads are about the held-record rows and 511 on
# every path, which the wait checker asserts without them.
HELD_TESTS := inst-alone inst-alone-deep inst-mix

UNIT_TESTS += $(addprefix test-top-,$(HELD_TESTS))

.PHONY: $(addprefix test-top-,$(HELD_TESTS))

$(addprefix test-top-,$(HELD_TESTS)): test-top-%:
	@mkdir -p $(HARNESS_BUILD)
	$(TOP_BUILD)
	$(TOP_RUN) +test=$*
