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
