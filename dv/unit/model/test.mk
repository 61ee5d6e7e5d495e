# Reference model: soft-float, kernels, traversal against brute force, float64 and divides

MODEL_DIR   := $(BUILD)/model
MODEL_CXX   ?= g++
MODEL_FLAGS := -O2 -std=c++17 -Wall -Wextra -Werror -ffp-contract=off -Idv/model -Idv/scene
MODEL_SEED  ?= 1
MODEL_COMMA := ,
MODEL_SEEDS ?= 1 2 3 4 5 6 7 8
MODEL_CORE  := dv/model/jrt_softfloat.cpp dv/model/jrt_kernels.cpp
MODEL_LIB   := $(MODEL_CORE) dv/model/jrt_model.cpp dv/scene/jrt_scene.cpp
MODEL_HDRS  := $(wildcard dv/model/*.h dv/scene/*.h)
MODEL_TOOLS := $(addprefix $(MODEL_DIR)/,jrt_fp_vectors jrt_kernel_test jrt_model_check jrt_scene_tool)

UNIT_TESTS += test-model

.PHONY: test-model test-model-long

$(MODEL_DIR)/jrt_fp_vectors: $(MODEL_CORE) dv/model/jrt_fp_vectors.cpp $(MODEL_HDRS)
	@mkdir -p $(MODEL_DIR)
	$(MODEL_CXX) $(MODEL_FLAGS) $(MODEL_CORE) dv/model/jrt_fp_vectors.cpp -o $@

$(MODEL_DIR)/jrt_kernel_test: $(MODEL_CORE) dv/model/jrt_kernel_test.cpp $(MODEL_HDRS)
	@mkdir -p $(MODEL_DIR)
	$(MODEL_CXX) $(MODEL_FLAGS) $(MODEL_CORE) dv/model/jrt_kernel_test.cpp -o $@

$(MODEL_DIR)/jrt_model_check: $(MODEL_LIB) dv/check/jrt_model_check.cpp $(MODEL_HDRS)
	@mkdir -p $(MODEL_DIR)
	$(MODEL_CXX) $(MODEL_FLAGS) $(MODEL_LIB) dv/check/jrt_model_check.cpp -o $@

$(MODEL_DIR)/jrt_scene_tool: $(MODEL_LIB) dv/scene/jrt_scene_tool.cpp $(MODEL_HDRS)
	@mkdir -p $(MODEL_DIR)
	$(MODEL_CXX) $(MODEL_FLAGS) $(MODEL_LIB) dv/scene/jrt_scene_tool.cpp -o $@

# Each step prints "<name>: N passed, M failed"; a step that exits non-zero
# without counting a failure still fails the run
MODEL_SUM = awk '/^[a-z0-9]+: [0-9]+ passed, [0-9]+ failed$$/ { p += $$2; f += $$4 } \
	END { f += failures; printf "model: %d passed, %d failed\n", p, f; exit f > 0 }'

define model_step
	( $(1) ) >> $(2) 2>&1 || echo "step failed: $(1)" >> $(2); \
	tail -n 1 $(2)
endef

test-model: $(MODEL_TOOLS)
	@rm -rf $(MODEL_DIR)/run && mkdir -p $(MODEL_DIR)/run
	@log=$(MODEL_DIR)/run/log; : > $$log; \
	$(call model_step,$(MODEL_DIR)/jrt_kernel_test,$$log); \
	$(call model_step,$(MODEL_DIR)/jrt_fp_vectors $(MODEL_SEED) 100000 $(MODEL_DIR)/run/fp_ops.bin $(MODEL_DIR)/run/fp_ratio.bin $(MODEL_DIR)/run/fp_cull.bin && $(PYTHON) dv/check/check_softfloat.py --ops $(MODEL_DIR)/run/fp_ops.bin --ratios $(MODEL_DIR)/run/fp_ratio.bin --culls $(MODEL_DIR)/run/fp_cull.bin --seed $(MODEL_SEED),$$log); \
	$(call model_step,$(MODEL_DIR)/jrt_scene_tool --kind grid --seed $(MODEL_SEED) --out $(MODEL_DIR)/run/grid && echo "scene: 1 passed$(MODEL_COMMA) 0 failed",$$log); \
	$(call model_step,$(MODEL_DIR)/jrt_model_check $(MODEL_SEED) $(MODEL_DIR)/run quick,$$log); \
	$(call model_step,$(PYTHON) dv/check/check_float64.py --dir $(MODEL_DIR)/run --seed $(MODEL_SEED),$$log); \
	$(call model_step,$(PYTHON) dv/check/check_softfloat.py --divides $(MODEL_DIR)/run/divides.bin --seed $(MODEL_SEED),$$log); \
	grep -E "FAIL|seed|step failed" $$log || true; \
	$(MODEL_SUM) failures=$$(grep -c "step failed" $$log) $$log

# Longer sweep outside CI: four times the rays on every seed of MODEL_SEEDS
test-model-long: $(MODEL_TOOLS)
	@fail=0; for seed in $(MODEL_SEEDS); do \
	  dir=$(MODEL_DIR)/long/$$seed; rm -rf $$dir; mkdir -p $$dir; \
	  $(MODEL_DIR)/jrt_model_check $$seed $$dir > $$dir/traversal.log || fail=1; \
	  tail -n 1 $$dir/traversal.log; \
	  $(PYTHON) dv/check/check_float64.py --dir $$dir --seed $$seed --show 0 > $$dir/float64.log || fail=1; \
	  grep FAIL $$dir/float64.log; tail -n 1 $$dir/float64.log; \
	  $(PYTHON) dv/check/check_softfloat.py --divides $$dir/divides.bin --seed $$seed || fail=1; \
	done; \
	if [ $$fail -eq 0 ]; then echo "model-long: 1 passed, 0 failed"; else echo "model-long: 0 passed, 1 failed"; exit 1; fi
