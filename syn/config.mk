# OpenROAD flow configuration for the whole receiver and its layout units on ASAP7
export PLATFORM = asap7

# LAYOUT UNIT
# APD_UNIT selects the block. The whole design (top) is synthesized and timed by make synth,
# and the units are laid out one at a time by make pnr.
APD_UNIT ?= top
unit_top      = apd_top
unit_frontend = apd_frontend
unit_codegen  = apd_codegen
unit_dll      = apd_dll
unit_carrier  = apd_carrier
unit_symsync  = apd_symsync
unit_suphost  = apd_suphost
unit_acq      = apd_acq

export DESIGN_NAME     = $(unit_$(APD_UNIT))
export DESIGN_NICKNAME = $(DESIGN_NAME)
ifeq ($(DESIGN_NAME),)
  $(error unknown APD_UNIT '$(APD_UNIT)')
endif

export VERILOG_FILES = $(shell cat $(APD_BUILD)/synth_files.txt)
export SDC_FILE      = $(APD_ROOT)/syn/constraints.sdc

# Reduced acquisition sizes are passed as top-level parameters (NAME VALUE pairs).
export VERILOG_TOP_PARAMS = $(APD_PARAMS)

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     :=
ifeq ($(APD_UNIT),top)
  export SYNTH_HIERARCHICAL = 1
endif

# MACROS
ifneq ($(filter top acq,$(APD_UNIT)),)
  apd_macros = $(shell cat $(APD_ROOT)/syn/macros.txt)
  export ADDITIONAL_LEFS = $(foreach macro,$(apd_macros),$(PLATFORM_DIR)/lef/$(macro).lef)
  export ADDITIONAL_LIBS = $(foreach macro,$(apd_macros),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
endif
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# CORNERS
export CORNER  = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY    ?= 0.55

# Hold is repaired with 10 ps in hand, because the flow repairs it on estimated parasitics
# and the extracted ones after detailed routing move fast-corner hold by a few picoseconds.
export HOLD_SLACK_MARGIN ?= 10
