# Layout of one unit of one build on ASAP7, from the synthesized netlist
# Both builds are too large to lay out whole, so the flow takes one unit at a
# time: make -f $FLOW_HOME/Makefile DESIGN_CONFIG=syn/config.mk GMB_BUILD=cpe GMB_UNIT=teq

GMB_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
GMB_BUILD ?= cpe
GMB_UNIT ?= teq
GMB_SYNTH_DIR ?= $(GMB_ROOT)/build/synth

export PLATFORM = asap7
export DESIGN_NAME = gmb_$(GMB_UNIT)
export DESIGN_NICKNAME = $(GMB_BUILD)_$(GMB_UNIT)

# Netlist of the whole build, in which every unit keeps its ports
export SYNTH_NETLIST_FILES = $(GMB_SYNTH_DIR)/$(GMB_BUILD)/gmb_eq_$(GMB_BUILD).v
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(GMB_ROOT)/syn/gmb_eq.sdc

# The vectoring block has a netlist and constraints of its own. Its units are
# named by instance (us_matrix for u_us_matrix), because a unit with an
# upstream and a downstream parameter set has two modules in the netlist, and
# synthesis names each after a digest of its parameters.
ifeq ($(GMB_BUILD),vec)
export SYNTH_NETLIST_FILES = $(GMB_SYNTH_DIR)/vec/gmb_vec.v
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(GMB_ROOT)/syn/gmb_vec.sdc
export DESIGN_NAME := $(shell awk '$$1 ~ /^gmb_vec_/ && $$2 == "u_$(GMB_UNIT)" {print $$1}' $(SYNTH_NETLIST_FILES))
endif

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

# Reset pins timed from the clock tree on, and the sign-off figures
export PRE_CTS_TCL = $(GMB_ROOT)/syn/gmb_reset_timed.tcl
export POST_FINAL_REPORT_TCL = $(GMB_ROOT)/syn/gmb_signoff.tcl

# The FEQ's clock tree spans its macros and is wide, and one output of the
# line-card FEQ missed hold at the fast corner by 5 ps after routing, because
# the repairs before routing run on estimated wires. Aim its hold repairs
# 20 ps past zero.
ifeq ($(GMB_UNIT),feq)
export HOLD_SLACK_MARGIN = 20
endif

# The line-card framer buffer's data outputs (m_fft_tdata) ended 3.8 ps short
# of hold at the fast corner after routing, so its repairs aim 5 ps past zero.
# A 20 ps margin moved the repairs enough to end 12 ps short instead.
ifeq ($(GMB_BUILD)_$(GMB_UNIT),lc_frm_buffer)
export HOLD_SLACK_MARGIN = 5
endif

# A vectoring matrix keeps its sync patterns in two 2048x39 macros, each
# taller (167 um) than the core that 40% utilization gives its few cells
ifneq ($(filter us_matrix ds_matrix,$(GMB_UNIT)),)
ifeq ($(GMB_BUILD),vec)
export CORE_UTILIZATION = 25
endif
endif

# The vectoring control unit has 3,460 pins, more than every second track of
# its die edge takes, so its pins take every track
ifeq ($(GMB_BUILD)-$(GMB_UNIT),vec-ctl)
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif

# The vectoring update unit missed hold at the fast corner by 2 ps after
# routing, between two stages of a tag shift register, so its hold repairs
# aim 20 ps past zero as the FEQ's do
ifeq ($(GMB_BUILD)-$(GMB_UNIT),vec-update)
export HOLD_SLACK_MARGIN = 20
endif

# The downstream store's port paths lost 27 ps of hold slack between global
# and detailed routing, so its hold repairs aim 40 ps past zero
ifeq ($(GMB_BUILD)-$(GMB_UNIT),vec-ds_coef)
export HOLD_SLACK_MARGIN = 40
endif

# The upstream store's clock tree spans 48 macros, and its ports launch at the
# fast corner's earliest clock arrival, so every level of the tree adds to the
# hold padding. A looser slew aim from the tool settings (GMB_CTS_EXTRA) builds
# 9 levels instead of 17, the lower density leaves room for hold buffers, and
# the hold repairs aim 20 ps past zero for what routing takes.
ifeq ($(GMB_BUILD)-$(GMB_UNIT),vec-us_coef)
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets $(GMB_CTS_EXTRA)
export PLACE_DENSITY = 0.40
export HOLD_SLACK_MARGIN = 20
endif
