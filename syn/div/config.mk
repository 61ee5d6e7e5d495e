# OpenROAD flow settings for one divider engine (ASAP7, slow corner)
DIV_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export PLATFORM = asap7
export DESIGN_NAME = jrt_div_engine
export DESIGN_NICKNAME = jrt_div_engine

export VERILOG_FILES = $(addprefix $(DIV_ROOT)/rtl/, \
	jrt_clock_gate.v jrt_lzc.v jrt_div_unpack.v jrt_div_step.v jrt_div_round.v jrt_div_engine.v)
export VERILOG_INCLUDE_DIRS = $(DIV_ROOT)/rtl
export SDC_FILE = $(DIV_ROOT)/syn/div/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

export CORNER = WC
export CORE_UTILIZATION = 50
export PLACE_DENSITY = 0.60
