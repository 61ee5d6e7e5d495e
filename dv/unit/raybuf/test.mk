# Ray buffer control groups unit test

BUILD ?= build

RAYBUF_BUILD := $(BUILD)/raybuf
RAYBUF_RTL := $(filter %.v,$(shell cat rtl/jrt_ray_buffer.f))
RAYBUF_SVA := rtl/sva/jrt_ray_field_chk.sv rtl/sva/jrt_ray_seq_chk.sv rtl/sva/jrt_ray_buffer_chk.sv
RAYBUF_TB := dv/unit/raybuf/tb_raybuf.cpp
RAYBUF_SIM := $(RAYBUF_BUILD)/obj/Vjrt_ray_buffer

UNIT_TESTS += test-raybuf

.PHONY: test-raybuf

test-raybuf: $(RAYBUF_SIM)
	$(RAYBUF_SIM) +verilator+rand+reset+2 +verilator+seed+1 +seed=1 +count=20000

$(RAYBUF_SIM): $(RAYBUF_RTL) $(RAYBUF_SVA) $(RAYBUF_TB) rtl/jrt_defs.vh rtl/jrt_ray_buffer.f dv/unit/raybuf/test.mk
	@mkdir -p $(RAYBUF_BUILD)
	verilator --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique \
	  -Irtl --top-module jrt_ray_buffer -Mdir $(RAYBUF_BUILD)/obj \
	  $(if $(SIM_OPT),-CFLAGS "$(SIM_OPT)") \
	  $(RAYBUF_RTL) $(RAYBUF_SVA) $(CURDIR)/$(RAYBUF_TB) >$(RAYBUF_BUILD)/verilate.log
