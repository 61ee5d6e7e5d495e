# Node cache and AXI master: directed cases from the design review and random traffic

CACHE_DIR := $(BUILD)/cache
CACHE_RTL := $(filter-out +incdir+%,$(shell cat rtl/jrt_node_cache.f rtl/jrt_axi_master.f | sort -u))
CACHE_SVA := rtl/sva/jrt_fifo_chk.sv rtl/sva/jrt_node_cache_chk.sv rtl/sva/jrt_node_cache_lists_chk.sv \
             rtl/sva/jrt_axi_master_chk.sv
CACHE_TB  := dv/unit/cache/tb_cache.v dv/unit/cache/tb_cache.cpp
CACHE_CYCLES ?= 60000
CACHE_SIM := $(CACHE_DIR)/Vtb_cache
CACHE_BUILD := flock $(CACHE_DIR)/build.lock $(MAKE) --no-print-directory $(CACHE_SIM)

UNIT_TESTS += test-cache test-cache-victim-bypass

.PHONY: test-cache test-cache-victim-bypass test-cache-long

$(CACHE_DIR)/Vtb_cache: $(CACHE_RTL) $(CACHE_SVA) $(CACHE_TB) rtl/jrt_defs.vh rtl/jrt_node_cache.f \
    rtl/jrt_axi_master.f dv/unit/cache/test.mk
	@mkdir -p $(CACHE_DIR)
	verilator --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique \
	  -Irtl --top-module tb_cache -Mdir $(CACHE_DIR) -CFLAGS "$(SIM_OPT) -ffp-contract=off" \
	  $(CACHE_RTL) $(CACHE_SVA) dv/unit/cache/tb_cache.v $(CURDIR)/dv/unit/cache/tb_cache.cpp \
	  -o Vtb_cache >$(CACHE_DIR)/verilate.log

# Two targets share the model and may run at once in make test, so it is built under a lock
test-cache:
	@mkdir -p $(CACHE_DIR)
	$(CACHE_BUILD)
	$(CACHE_SIM) +seed=1 +cycles=$(CACHE_CYCLES) +verilator+rand+reset+2 +verilator+seed+1

# The rule 8 bypass case on its own
test-cache-victim-bypass:
	@mkdir -p $(CACHE_DIR)
	$(CACHE_BUILD)
	$(CACHE_SIM) +case=victim-bypass +verilator+rand+reset+2 +verilator+seed+1

# Longer random run on other seeds, kept out of CI
test-cache-long: $(CACHE_DIR)/Vtb_cache
	$(CACHE_DIR)/Vtb_cache +seed=2 +cycles=400000 +verilator+rand+reset+2 +verilator+seed+2
	$(CACHE_DIR)/Vtb_cache +seed=3 +cycles=400000 +verilator+rand+reset+2 +verilator+seed+3
