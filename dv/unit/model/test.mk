# Reference model: soft-float, kernels, traversal and scene checks

MODEL_DIR   := $(BUILD)/model
MODEL_CXX   ?= g++
MODEL_FLAGS := -O2 -std=c++17 -Wall -Wextra -Werror -ffp-contract=off -Idv/model -Idv/scene
MODEL_SEED  ?= 1
MODEL_CORE  := dv/model/jrt_softfloat.cpp dv/model/jrt_kernels.cpp
MODEL_HDRS  := $(wildcard dv/model/*.h dv/scene/*.h)

UNIT_TESTS += test-model

.PHONY: test-model

$(MODEL_DIR)/jrt_fp_vectors: $(MODEL_CORE) dv/model/jrt_fp_vectors.cpp $(MODEL_HDRS)
	@mkdir -p $(MODEL_DIR)
	$(MODEL_CXX) $(MODEL_FLAGS) $(MODEL_CORE) dv/model/jrt_fp_vectors.cpp -o $@

$(MODEL_DIR)/jrt_kernel_test: $(MODEL_CORE) dv/model/jrt_kernel_test.cpp $(MODEL_HDRS)
	@mkdir -p $(MODEL_DIR)
	$(MODEL_CXX) $(MODEL_FLAGS) $(MODEL_CORE) dv/model/jrt_kernel_test.cpp -o $@

test-model: $(MODEL_DIR)/jrt_fp_vectors $(MODEL_DIR)/jrt_kernel_test
	@fail=0; \
	$(MODEL_DIR)/jrt_kernel_test || fail=1; \
	$(MODEL_DIR)/jrt_fp_vectors $(MODEL_SEED) 100000 $(MODEL_DIR)/fp_ops.bin $(MODEL_DIR)/fp_ratio.bin || fail=1; \
	$(PYTHON) dv/check/check_softfloat.py --ops $(MODEL_DIR)/fp_ops.bin --ratios $(MODEL_DIR)/fp_ratio.bin --seed $(MODEL_SEED) || fail=1; \
	if [ $$fail -eq 0 ]; then echo "model: 1 passed, 0 failed"; else echo "model: 0 passed, 1 failed"; exit 1; fi
