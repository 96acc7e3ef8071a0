# Commands of the team's simulator, synthesis and elaboration tools, included by the Makefile

SIM := poppy
SYNTH := gatesyn

# Compiled designs are kept by content, so parallel runs of one build share one
SIM_CACHE := --cache $(BUILD)/sim-cache

TOOL_VERSIONS := gatesyn laypnr poppy eqcheck

# Elaboration check of one build: $(call elab_cmd,TOP,FILE_LIST)
# The macros are black boxes, declared by their simulation models, which the
# check trusts and does not judge. There is no clock gate in the design, so
# no gate module is named.
elab_cmd = $(SYNTH) lint --top $(1) --rules chip --no-latches \
	$(foreach macro,$(MACROS),--blackbox $(macro) --ours $(MEM_DIR)/$(macro).sv) \
	-F $(2)

# Top-level test: $(call sim_top_cmd,BUILD,SEED,ARGUMENTS)
# The design under test starts from a random two-state state drawn from the
# seed, and the testbench around it stays four-state.
sim_top_cmd = $(SIM) sim $(SIM_CACHE) $(addprefix -F ,$(RTL_LIST_$(1)) $(MEM_SIM_LIST) $(call chk_list,$(1)) \
	$(call tb_list,$(1))) --top $(call tb_top,$(1)) $(TB_DEFINES_$(1)) --seed $(2) \
	--two-state=random:$(2) $(addprefix --two-state-module ,$(TOP_$(1))) \
	$(addprefix -sv_lib ,$(MODEL_LIB_$(1))) $(3)

# Unit test: $(call sim_unit_cmd,UNIT_LIST,TOP,SEED,MODEL_LIBRARY)
sim_unit_cmd = $(SIM) sim $(SIM_CACHE) -F $(1) --top $(2) --seed $(3) $(foreach lib,$(4),-sv_lib $(lib))

# Compile only, to tell a build error from a failed test
sim_elab_top_cmd = $(SIM) elab $(addprefix -F ,$(RTL_LIST_$(1)) $(MEM_SIM_LIST) $(call chk_list,$(1)) \
	$(call tb_list,$(1))) --top $(call tb_top,$(1)) $(TB_DEFINES_$(1))
sim_elab_unit_cmd = $(SIM) elab -F $(1) --top $(2)

# Synthesis of one build: $(call synth_cmd,TOP,FILE_LIST,OUT_DIR)
synth_cmd = $(SYNTH) $(ROOT)/tools/gmb_synth.tcl $(1) $(2) $(SDC_FILE) $(3) $(JOBS) "$(UNIT_MODULES)" $(SYNTH_LIBS)

# Tool versions as they print them, failing on a missing tool
tool_versions_cmd = for tool in $(TOOL_VERSIONS); do \
	command -v $$tool > /dev/null || { echo "$$tool is not installed"; exit 1; }; \
	$$tool --version 2>&1 | head -n 1; done

# Gate level: $(call sim_gate_cmd,NETLISTS,TOP,ARGUMENTS)
# The kit's functional cell models run with their timing paths off, and the
# netlist starts from unknown values.
GATE_CELL_DIR := $(PLATFORM_DIR)/verilog/stdcell
GATE_CELL_MODELS := $(wildcard $(GATE_CELL_DIR)/asap7sc7p5t_*_RVT_TT_*.v) $(GATE_CELL_DIR)/empty.v
sim_gate_cmd = $(SIM) sim -nospecify $(GATE_CELL_MODELS) -F $(MEM_SIM_LIST) $(ROOT)/rtl/pkg/gmb_pkg.sv \
	$(1) --top $(2) $(if $(MODEL_LIB),-sv_lib $(MODEL_LIB)) $(3)

# Layout of one unit in the stock OpenROAD flow, run in the unit's folder.
# The flow's stages must run one after another. The virtual port clock of the
# SDC follows the unit's clock tree by a hook after the floorplan, and a hook
# after detailed routing repairs timing on the routed wires.
# $(call pnr_cmd,BUILD,UNIT)
PNR_EXE := /usr/local/bin/laypnr
pnr_cmd = $(MAKE) -j1 --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(ROOT)/syn/config.mk \
	GMB_BUILD=$(1) GMB_UNIT=$(2) GMB_SYNTH_DIR=$(SYNTH_DIR) OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES) \
	POST_FLOORPLAN_TCL=$(ROOT)/tools/gmb_port_clock.tcl \
	POST_DETAIL_ROUTE_TCL=$(ROOT)/tools/gmb_route_repair.tcl GMB_CTS_EXTRA="$(PNR_CTS_EXTRA_$(1)_$(2))"

# laypnr's tree builder takes a slew aim of its own (-max_slew, in ps). The
# upstream coefficient store's tree spans 48 macros, and at the default aim it
# grows 17 levels deep, which its port hold checks cannot afford.
PNR_CTS_EXTRA_vec_us_coef := -max_slew 70

# Equivalence of one routed unit with its RTL, run in the unit's folder of
# build/eq with the inputs one folder below, as the checker requires. The
# macros are boxes, declared by their simulation models:
# $(call eq_cmd,UNIT_MODULE,PARAMETERS,ROUTED_NETLIST,FILE_LIST[,NETLIST_MODULE])
# A unit synthesized with two parameter sets has a renamed module in the
# netlist, given as NETLIST_MODULE.
EQ_DIR_INPUTS := in
eq_cmd = rm -rf $(EQ_DIR_INPUTS) && mkdir -p $(EQ_DIR_INPUTS) && cp $(3) $(EQ_DIR_INPUTS)/net.v && \
	$(SYNTH) ref --top $(1) $(foreach param,$(2),-G $(param)) \
	$(foreach macro,$(MACROS),--blackbox $(macro)) -F $(4) -F $(MEM_SIM_LIST) \
	-o $(EQ_DIR_INPUTS)/ref.v --findings $(EQ_DIR_INPUTS)/findings.txt && \
	python3 $(ROOT)/tools/gmb_eq_job.py --top $(1) --reference $(EQ_DIR_INPUTS)/ref.v \
	--netlist $(EQ_DIR_INPUTS)/net.v $(if $(5),--netlist-top $(5)) \
	$(filter-out $(foreach macro,$(MACROS),$(LIB_DIR)/$(macro).lib),$(SYNTH_LIBS)) > job.yaml && \
	eqcheck --config job.yaml
