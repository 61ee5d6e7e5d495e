# OpenROAD flow configuration for one build; JRT_ROOT and DESIGN_NAME come from the Makefile
export PLATFORM            = asap7
export DESIGN_NICKNAME     = $(DESIGN_NAME)
export VERILOG_FILES       = $(addprefix $(JRT_ROOT)/,$(shell grep -v '^+' $(JRT_ROOT)/rtl/$(DESIGN_NAME).f))
export VERILOG_INCLUDE_DIRS = $(JRT_ROOT)/rtl
export SDC_FILE            = $(JRT_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc -nofsm
export ADDER_MAP_FILE      =

export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION    = 40
export PLACE_DENSITY       = 0.60
export MACRO_PLACE_HALO    = 2 2
export GDS_ALLOW_EMPTY     = fake.*
