# Foligno-RX unit layout on the ASAP7 reference flow

# Source tree and unit, set by make pnr
FOL_SRC ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
FOL_UNIT ?= fol_siso

export PLATFORM = asap7
export DESIGN_NAME = $(FOL_UNIT)
export DESIGN_NICKNAME = pnr_$(FOL_UNIT)

# Default build, the unit as top with its RAM wrappers on macros
export VERILOG_FILES = $(addprefix $(FOL_SRC)/,$(shell cat $(FOL_SRC)/rtl/fol.f))
export VERILOG_DEFINES = -D FOL_ASAP7_MACROS
export SDC_FILE = $(FOL_SRC)/syn/pnr_constraint.sdc

# Front end and synthesis options
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 0
export NUM_CORES ?= $(shell nproc)

# Memory macros the RAM wrappers can map to
FOL_MACROS = fakeram7_128x64 fakeram7_2048x39 fakeram7_256x256 \
  fakeram7_256x32 fakeram7_256x34 fakeram7_64x21 fakeram7_64x25 \
  fakeram7_64x256 fakeram7_64x28 fakeram_256x128 fakeram_256x64 \
  fakeram_32x46 fakeram_512x8 fakeram_64x20 fakeram_64x22 \
  fakeregfile_128x64 fakeregfile_32x46 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach m,$(FOL_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(FOL_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

# Corners, slow corner first
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Power grid, with straps over every macro
export PDN_TCL = $(FOL_SRC)/syn/pnr_pdn.tcl

# Macro handling and adder mapping
export MACRO_PLACE_HALO = 2 2
FOL_MACRO_PLACEMENT = $(wildcard $(FOL_SRC)/syn/pnr_macros_$(FOL_UNIT).tcl)
ifneq ($(FOL_MACRO_PLACEMENT),)
export MACRO_PLACEMENT_TCL = $(FOL_MACRO_PLACEMENT)
endif
export GDS_ALLOW_EMPTY = fake.*
export ADDER_MAP_FILE :=

# Hold repair margin in ps, for the loss after routing (pnr_constraint.sdc)
export HOLD_SLACK_MARGIN = 20

# Floorplan
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
