# Layout of the line-card build on ASAP7, from the synthesized netlist

export PLATFORM = asap7
export DESIGN_NAME = gmb_eq_lc
export DESIGN_NICKNAME = gmb_eq_lc

GMB_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

# Synthesis runs outside the flow and hands over its netlist
export SYNTH_NETLIST_FILES = $(GMB_ROOT)/build/synth/lc/gmb_eq_lc.v
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(GMB_ROOT)/syn/gmb_eq.sdc

# SRAM macros
GMB_MACROS = fakeram7_2048x39 fakeram7_256x32 fakeram7_256x34
export ADDITIONAL_LEFS = $(foreach macro,$(GMB_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(GMB_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY = 0.60
