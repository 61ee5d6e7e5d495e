# Divider pool unit test
BUILD ?= build
PYTHON ?= python3

DIV_DIR := $(BUILD)/div
DIV_SEED ?= 1
DIV_SCALE ?= 1
DIV_VERILATOR_FLAGS := --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique \
	-Irtl --top-module jrt_div_pool -Mdir $(DIV_DIR)/obj -o Vdiv_tb \
	-CFLAGS "$(SIM_OPT) -ffp-contract=off"

UNIT_TESTS += test-div

.PHONY: test-div test-div-sweep
test-div:
	mkdir -p $(DIV_DIR)
	$(PYTHON) dv/unit/div/gen_vectors.py --seed $(DIV_SEED) --scale $(DIV_SCALE) --out $(DIV_DIR)/vectors.txt
	verilator $(DIV_VERILATOR_FLAGS) -f rtl/jrt_div_pool.f rtl/sva/jrt_div_pool_chk.sv \
		dv/unit/div/tb_div.cpp > $(DIV_DIR)/verilate.log 2>&1 || (cat $(DIV_DIR)/verilate.log; exit 1)
	$(DIV_DIR)/obj/Vdiv_tb +vectors=$(DIV_DIR)/vectors.txt +seed=$(DIV_SEED) \
		+verilator+rand+reset+2 +verilator+seed+$(DIV_SEED)

# Longer random run on another seed, kept out of CI
test-div-sweep:
	$(MAKE) test-div DIV_SEED=2 DIV_SCALE=10
