# Gambrel-EQ build and test flow
# The tools' own commands are in tools/flow.mk.

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
BUILD := $(ROOT)/build
JOBS ?= $(shell nproc)

# Run in parallel with whole outputs unless the caller chose a job count
ifeq ($(filter -j%,$(MAKEFLAGS)),)
MAKEFLAGS += -j$(JOBS)
endif
MAKEFLAGS += --output-sync=target

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c

# Builds
BUILDS := cpe lc
TOP_cpe := gmb_eq_cpe
TOP_lc := gmb_eq_lc
RTL_LIST_cpe := $(ROOT)/rtl/gmb_eq_cpe.f
RTL_LIST_lc := $(ROOT)/rtl/gmb_eq_lc.f

# The vectoring block is a top of its own, with its own testbench and model.
# Lint, elaboration and tests cover it beside the two equalizer builds.
TOP_vec := gmb_vec
RTL_LIST_vec := $(ROOT)/rtl/vec/gmb_vec.f
LINT_BUILDS := $(BUILDS) vec
TEST_BUILDS := $(BUILDS) vec int

MEM_DIR := $(ROOT)/rtl/mem
MEM_SIM_LIST := $(MEM_DIR)/mem_sim.f
MACROS := $(sort $(basename $(notdir $(wildcard $(MEM_DIR)/fakeram*.sv))))

# Testbench
TB_LIST := $(ROOT)/dv/tb/tb.f
CHK_LIST := $(ROOT)/dv/chk/chk.f
TB_TOP ?= tb_top
TB_DEFINES_cpe ?= -D GMB_BUILD_CPE
TB_DEFINES_lc ?= -D GMB_BUILD_LC
TB_PASS_LINE ?= GMB-RESULT PASS
TB_LIST_vec := $(ROOT)/dv/vec/tb/tb.f
CHK_LIST_vec := $(ROOT)/dv/vec/chk.f
TB_TOP_vec := tb_vec
# The integration bench runs the line card and the vectoring block in one
# testbench, whose list holds both designs and their checkers.
-include $(ROOT)/dv/vec/int/int.mk
TOP_int := $(VEC_INT_RANDOM_START)
RTL_LIST_int :=
CHK_LIST_int :=
TB_LIST_int := $(VEC_INT_LIST)
TB_TOP_int := $(VEC_INT_TOP)
TESTS_int := $(TESTS_VEC_INT)
build_list = $(if $(filter undefined,$(origin $(1)_$(2))),$($(1)),$($(1)_$(2)))
tb_list = $(call build_list,TB_LIST,$(1))
chk_list = $(call build_list,CHK_LIST,$(1))
tb_top = $(call build_list,TB_TOP,$(1))
TEST_TIMEOUT ?= 480
# Verilator runs the longer unit testbenches several times slower than the
# simulator, so its runs get a limit of their own, as coverage runs do.
UNIT_VERILATOR_TIMEOUT ?= 1200
include $(ROOT)/dv/tests/tests.mk
-include $(ROOT)/dv/vec/tests.mk

# Reference model, built once with the project's floating-point flags
MODEL_SOURCES := $(wildcard $(ROOT)/dv/model/*.c)
MODEL_HEADERS := $(wildcard $(ROOT)/dv/model/*.h)
MODEL_CFLAGS := -O2 -std=gnu11 -fPIC -ffp-contract=off -Wall -Wextra
MODEL_INCLUDES := -I$(ROOT)/dv/model -I$(shell verilator --getenv VERILATOR_ROOT)/include/vltstd
MODEL_LIB := $(if $(MODEL_SOURCES),$(BUILD)/model/libgmb_model.so)
VEC_MODEL_SOURCES := $(wildcard $(ROOT)/dv/vec/model/*.c)
VEC_MODEL_HEADERS := $(wildcard $(ROOT)/dv/vec/model/*.h)
VEC_MODEL_LIB := $(if $(VEC_MODEL_SOURCES),$(BUILD)/model/libgmb_vec_model.so)
MODEL_LIB_cpe := $(MODEL_LIB)
MODEL_LIB_lc := $(MODEL_LIB)
MODEL_LIB_vec := $(VEC_MODEL_LIB)
MODEL_LIB_int := $(MODEL_LIB) $(VEC_MODEL_LIB)

# Synthesis, ASAP7 slow corner, macros last
FLOW_HOME ?= /opt/orfs/flow
PLATFORM_DIR := $(FLOW_HOME)/platforms/asap7
LIB_DIR := $(PLATFORM_DIR)/lib/NLDM
SDC_FILE := $(ROOT)/syn/gmb_eq.sdc

# Units that keep their ports in synthesis, each laid out alone
UNIT_MODULES := gmb_afe_fifo gmb_frm_timing gmb_frm_buffer gmb_teq gmb_cor gmb_slv gmb_trk gmb_feq gmb_ctl

# The vectoring block has units and constraints of its own
UNIT_MODULES_vec := gmb_vec_buffer gmb_vec_matrix gmb_vec_coef gmb_vec_update gmb_vec_ctl
SDC_FILE_vec := $(ROOT)/syn/gmb_vec.sdc
synth-vec: UNIT_MODULES := $(UNIT_MODULES_vec)
synth-vec: SDC_FILE := $(SDC_FILE_vec)
SYNTH_LIBS := \
	$(LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	$(LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	$(LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	$(LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	$(LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
	$(foreach macro,$(MACROS),$(LIB_DIR)/$(macro).lib)

include $(ROOT)/tools/flow.mk

.PHONY: all lint elab test synth mutants pnr clean tool-versions
all: lint elab test

# Lint
VERILATOR_LINT := verilator -Wall --lint-only $(ROOT)/lint/verilator.vlt
SLANG_LINT := slang -q

lint: $(addprefix lint-verilator-,$(LINT_BUILDS)) $(addprefix lint-slang-,$(LINT_BUILDS))

lint-verilator-%:
	$(VERILATOR_LINT) -F $(RTL_LIST_$*) -F $(MEM_SIM_LIST) --top-module $(TOP_$*)

lint-slang-%:
	$(SLANG_LINT) -F $(RTL_LIST_$*) -F $(MEM_SIM_LIST) --top $(TOP_$*)

# Elaboration by synthesis: no latch, loop, undriven or multiply driven net
elab: $(addprefix elab-,$(LINT_BUILDS))

elab-%:
	$(call elab_cmd,$(TOP_$*),$(RTL_LIST_$*))

# Reference model library
$(BUILD)/model/libgmb_model.so: $(MODEL_SOURCES) $(MODEL_HEADERS) $(ROOT)/sw/gmb_regs.h
	@mkdir -p $(@D)
	gcc $(MODEL_CFLAGS) $(MODEL_INCLUDES) -shared -o $@ $(MODEL_SOURCES) -lm

$(BUILD)/model/libgmb_vec_model.so: $(VEC_MODEL_SOURCES) $(VEC_MODEL_HEADERS) $(wildcard $(ROOT)/sw/gmb_vec_regs.h)
	@mkdir -p $(@D)
	gcc $(MODEL_CFLAGS) $(MODEL_INCLUDES) -I$(ROOT)/dv/vec/model -I$(ROOT)/sw -shared -o $@ $(VEC_MODEL_SOURCES) -lm

# Tests
# Every test leaves a log and a one-word result, so one failure never stops
# the others. The summary judges them all at the end.
TEST_DIR := $(BUILD)/test
test_name = $(word 1,$(subst :, ,$(1)))
test_seed = $(word 2,$(subst :, ,$(1)))
comma := ,
TESTS_cpe := $(TESTS_CPE)
TESTS_lc := $(TESTS_LC)
TESTS_vec := $(TESTS_VEC)
TOP_RESULTS := $(foreach build,$(TEST_BUILDS),$(foreach entry,$(TESTS_$(build)),\
	$(TEST_DIR)/$(build)/$(call test_name,$(entry))-$(call test_seed,$(entry)).result))

# Judge a finished run: $(call judge,LOG,EXIT_STATUS_FILE,RESULT)
judge = if [[ "$$(cat $(2))" == 0 ]] && grep -q -F -- '$(TB_PASS_LINE)' $(1); then echo passed > $(3); else echo "failed (exit $$(cat $(2)))" > $(3); fi

define top_test_rule
$(TEST_DIR)/$(1)/$(2)-$(3).result: $(MODEL_LIB_$(1)) FORCE
	@mkdir -p $$(@D) && rm -f $$@
	@cd $$(@D) && timeout $(or $(4),$(TEST_TIMEOUT)) $$(call sim_top_cmd,$(1),$(3),+TEST=$(2) $$(TB_PLUSARGS_$(2))) \
		> $(2)-$(3).log 2>&1; echo $$$$? > $(2)-$(3).exit
	@$$(call judge,$(TEST_DIR)/$(1)/$(2)-$(3).log,$(TEST_DIR)/$(1)/$(2)-$(3).exit,$$@)
endef

$(foreach build,$(TEST_BUILDS),$(foreach entry,$(TESTS_$(build)),\
	$(eval $(call top_test_rule,$(build),$(call test_name,$(entry)),$(call test_seed,$(entry))))))

# Unit testbenches: dv/unit/NAME/unit.f with top tb_NAME, run in the simulator
# from unknown values and in Verilator from random values. An optional
# dv/unit/NAME/unit.mk may set UNIT_SEED_NAME, and UNIT_MODEL_NAME = yes to
# link the reference model.
UNITS := $(sort $(notdir $(patsubst %/unit.f,%,$(wildcard $(ROOT)/dv/unit/*/unit.f))))
-include $(wildcard $(ROOT)/dv/unit/*/unit.mk)
UNIT_SEED ?= 1
UNIT_DIR := $(BUILD)/unit
UNIT_RESULTS := $(foreach unit,$(UNITS),$(UNIT_DIR)/$(unit)/sim.result $(UNIT_DIR)/$(unit)/verilator.result)
unit_seed = $(or $(UNIT_SEED_$(1)),$(UNIT_SEED))
unit_model = $(if $(UNIT_MODEL_$(1)),$(MODEL_LIB))
unit_csrc = $(wildcard $(ROOT)/dv/unit/$(1)/*.c)
unit_clib = $(if $(call unit_csrc,$(1)),$(UNIT_DIR)/$(1)/libunit.so)
unit_libs = $(call unit_model,$(1)) $(call unit_clib,$(1))
VERILATOR_SIM := verilator $(ROOT)/lint/verilator.vlt --binary --timing --assert -Wno-fatal \
	--x-assign unique --x-initial unique -CFLAGS -O1 -j $(JOBS)

define unit_rules
$(UNIT_DIR)/$(1)/libunit.so: $(call unit_csrc,$(1))
	@mkdir -p $$(@D)
	gcc $(MODEL_CFLAGS) $(MODEL_INCLUDES) -shared -o $$@ $$^ -lm

.PHONY: unit-$(1)
unit-$(1): $(UNIT_DIR)/$(1)/sim.result $(UNIT_DIR)/$(1)/verilator.result
	@$(MAKE) --no-print-directory test-summary RESULTS="$$^"

$(UNIT_DIR)/$(1)/sim.result: $(call unit_libs,$(1)) FORCE
	@mkdir -p $$(@D) && rm -f $$@
	@cd $$(@D) && timeout $(TEST_TIMEOUT) \
		$$(call sim_unit_cmd,$(ROOT)/dv/unit/$(1)/unit.f,tb_$(1),$(call unit_seed,$(1)),$(call unit_libs,$(1))) \
		> sim.log 2>&1; echo $$$$? > sim.exit
	@$$(call judge,$(UNIT_DIR)/$(1)/sim.log,$(UNIT_DIR)/$(1)/sim.exit,$$@)

$(UNIT_DIR)/$(1)/verilator.result: $(call unit_libs,$(1)) FORCE
	@mkdir -p $$(@D) && rm -f $$@
	@cd $$(@D) && { $(VERILATOR_SIM) -Mdir obj -F $(ROOT)/dv/unit/$(1)/unit.f --top-module tb_$(1) \
		$(foreach lib,$(call unit_libs,$(1)),$(lib) -LDFLAGS -Wl$$(comma)-rpath$$(comma)$(dir $(lib))) \
		&& timeout $(UNIT_VERILATOR_TIMEOUT) ./obj/Vtb_$(1) +verilator+rand+reset+2 +verilator+seed+$(call unit_seed,$(1)); \
		} > verilator.log 2>&1; echo $$$$? > verilator.exit
	@$$(call judge,$(UNIT_DIR)/$(1)/verilator.log,$(UNIT_DIR)/$(1)/verilator.exit,$$@)
endef

$(foreach unit,$(UNITS),$(eval $(call unit_rules,$(unit))))

# Compile only, for the mutant runs
sim-elab-unit-%:
	$(call sim_elab_unit_cmd,$(ROOT)/dv/unit/$*/unit.f,tb_$*)

sim-elab-%:
	$(call sim_elab_top_cmd,$*)

# Reference model checks: its own selftest against independent
# implementations, and its FFT engine against NumPy
MODEL_CHECK_DIR := $(BUILD)/model-check
MODEL_CORE_SOURCES := $(MODEL_SOURCES)
MODEL_RESULTS := $(MODEL_CHECK_DIR)/selftest.result $(MODEL_CHECK_DIR)/numpy.result \
	$(if $(VEC_MODEL_SOURCES),$(MODEL_CHECK_DIR)/vec_selftest.result $(MODEL_CHECK_DIR)/vec_zf.result)

.PHONY: model-check
model-check: $(MODEL_RESULTS)
	@$(MAKE) --no-print-directory test-summary RESULTS="$^"

$(MODEL_CHECK_DIR)/selftest.result: FORCE
	@mkdir -p $(@D) && rm -f $@
	@{ gcc -O2 -std=gnu11 -ffp-contract=off -Wall -Wextra -I$(ROOT)/dv/model -I$(ROOT)/sw \
		-o $(@D)/gmb_selftest $(ROOT)/dv/model/selftest/gmb_selftest.c $(MODEL_CORE_SOURCES) -lm \
		&& timeout $(TEST_TIMEOUT) $(@D)/gmb_selftest $(ROOT); } > $(@D)/selftest.log 2>&1; \
		echo $$? > $(@D)/selftest.exit
	@if [[ "$$(cat $(@D)/selftest.exit)" == 0 ]] && grep -q -F 'SELFTEST PASSED' $(@D)/selftest.log; \
		then echo passed > $@; else echo "failed (exit $$(cat $(@D)/selftest.exit))" > $@; fi

$(MODEL_CHECK_DIR)/numpy.result: FORCE
	@mkdir -p $(@D) && rm -f $@
	@timeout $(TEST_TIMEOUT) python3 $(ROOT)/dv/model/check_numpy.py > $(@D)/numpy.log 2>&1; \
		echo $$? > $(@D)/numpy.exit
	@if [[ "$$(cat $(@D)/numpy.exit)" == 0 ]] && grep -q -F 'NUMPY CHECK PASSED' $(@D)/numpy.log; \
		then echo passed > $@; else echo "failed (exit $$(cat $(@D)/numpy.exit))" > $@; fi

# The vectoring model's selftest, and its double-precision solutions against NumPy
$(MODEL_CHECK_DIR)/vec_selftest.result: FORCE
	@mkdir -p $(@D) && rm -f $@
	@{ gcc -O2 -std=gnu11 -ffp-contract=off -Wall -Wextra -I$(ROOT)/dv/vec/model -I$(ROOT)/sw \
		$(MODEL_INCLUDES) -o $(@D)/gmb_vec_selftest $(ROOT)/dv/vec/model/selftest/gmb_vec_selftest.c \
		$(VEC_MODEL_SOURCES) -lm && timeout $(TEST_TIMEOUT) $(@D)/gmb_vec_selftest $(ROOT); } \
		> $(@D)/vec_selftest.log 2>&1; echo $$? > $(@D)/vec_selftest.exit
	@if [[ "$$(cat $(@D)/vec_selftest.exit)" == 0 ]] && grep -q -F 'VEC SELFTEST PASSED' $(@D)/vec_selftest.log; \
		then echo passed > $@; else echo "failed (exit $$(cat $(@D)/vec_selftest.exit))" > $@; fi

$(MODEL_CHECK_DIR)/vec_zf.result: $(VEC_MODEL_LIB) FORCE
	@mkdir -p $(@D) && rm -f $@
	@timeout $(TEST_TIMEOUT) python3 $(ROOT)/dv/vec/model/check_zf.py $(VEC_MODEL_LIB) > $(@D)/vec_zf.log 2>&1; \
		echo $$? > $(@D)/vec_zf.exit
	@if [[ "$$(cat $(@D)/vec_zf.exit)" == 0 ]] && grep -q -F 'VEC ZF CHECK PASSED' $(@D)/vec_zf.log; \
		then echo passed > $@; else echo "failed (exit $$(cat $(@D)/vec_zf.exit))" > $@; fi

# Lint and elaboration finish first when they are asked for together with
# the tests, so the summary stays the last line.
test: $(MODEL_RESULTS) $(UNIT_RESULTS) $(TOP_RESULTS) | $(filter lint elab,$(MAKECMDGOALS))
	@$(MAKE) --no-print-directory test-summary RESULTS="$(MODEL_RESULTS) $(UNIT_RESULTS) $(TOP_RESULTS)" \
		REQUIRED="$(foreach build,$(TEST_BUILDS),$(if $(TESTS_$(build)),,$(build)))" \
		SUMMARY=$(TEST_DIR)/summary.txt

.PHONY: test-summary
# A failing test named in the known-failures list is reported as such and
# listed in the README's known issues; it does not fail the run.
KNOWN_FAILURES := $(ROOT)/dv/tests/known_failures

test-summary:
	@mkdir -p $(TEST_DIR)
	@passed=0; failed=0; known=0; \
	for build in $(REQUIRED); do \
		echo "no top-level tests listed for build $$build"; failed=$$((failed + 1)); \
	done; \
	for result in $(RESULTS); do \
		name=$${result#$(BUILD)/}; name=$${name%.result}; \
		reason=$$(awk -v name="$$name" '$$1 == name { $$1 = ""; sub(/^ /, ""); print }' $(KNOWN_FAILURES) 2>/dev/null); \
		if [[ -f $$result && "$$(cat $$result)" == passed ]]; then \
			passed=$$((passed + 1)); echo "PASS $$name$${reason:+ (listed as a known failure, now passing)}"; \
		elif [[ -n $$reason ]]; then \
			known=$$((known + 1)); echo "KNOWN FAILURE $$name: $$reason"; \
		else \
			failed=$$((failed + 1)); echo "FAIL $$name: $$(cat $$result 2>/dev/null || echo 'no result')"; \
		fi; \
	done; \
	[[ $$known == 0 ]] || echo "$$known known failures, listed in the README"; \
	echo "$$passed passed, $$failed failed" $(if $(SUMMARY),| tee $(SUMMARY)); \
	[[ $$failed == 0 ]]

# Power-up training of the four line-card lines at the largest job the
# interface allows, outside CI. It prints the time from the release of reset
# to the end of the last line's sequence.
BRINGUP_DIR := $(TEST_DIR)/bringup
BRINGUP_ARGS := +TEST=bringup +BRINGUP_LOG2N=13 +BRINGUP_TAPS=32 +BRINGUP_WINDOW=128 \
	+BRINGUP_DELAYS=32 +MAX_CYCLES=400000000
.PHONY: bringup
bringup: $(MODEL_LIB)
	@mkdir -p $(BRINGUP_DIR) && rm -f $(BRINGUP_DIR)/bringup-1.result
	@cd $(BRINGUP_DIR) && timeout 7200 $(call sim_top_cmd,lc,1,$(BRINGUP_ARGS)) \
		> bringup-1.log 2>&1; echo $$? > bringup-1.exit
	@$(call judge,$(BRINGUP_DIR)/bringup-1.log,$(BRINGUP_DIR)/bringup-1.exit,$(BRINGUP_DIR)/bringup-1.result)
	@grep -h 'GMB-BRINGUP' $(BRINGUP_DIR)/bringup-1.log || echo "no bring-up figure in the log"
	@[[ "$$(cat $(BRINGUP_DIR)/bringup-1.result)" == passed ]]

# Integration bench of the line card with the upstream canceller, and its figures
VEC_INT_RESULTS := $(foreach entry,$(TESTS_int),$(TEST_DIR)/int/$(call test_name,$(entry))-$(call test_seed,$(entry)).result)
.PHONY: vec-int
vec-int: $(VEC_INT_RESULTS)
	@grep -h 'GMB-VEC-FIGURE' $(VEC_INT_RESULTS:.result=.log) || echo "no integration figure in the logs"
	@$(MAKE) --no-print-directory test-summary RESULTS="$^"

# Implementation noise per FFT size, with loaded coefficients and with
# coefficients the FEQ trained, held and adapting
.PHONY: noise
NOISE_TESTS := noise noise_trained
noise: $(foreach build,$(BUILDS),$(foreach test,$(NOISE_TESTS),$(TEST_DIR)/$(build)/$(test)-1.result))
	@for build in $(BUILDS); do \
		for test in $(NOISE_TESTS); do \
			grep -h 'GMB-NOISE' $(TEST_DIR)/$$build/$$test-1.log | sed "s/^/$$build: /"; \
		done; \
	done
	@for result in $^; do [[ "$$(cat $$result)" == passed ]] || { echo "FAIL $$result"; exit 1; }; done

# Synthesis at full size of both equalizer builds and the vectoring block
SYNTH_DIR := $(BUILD)/synth
synth: $(addprefix synth-,$(BUILDS)) synth-vec

synth-%:
	@rm -rf $(SYNTH_DIR)/$* && mkdir -p $(SYNTH_DIR)/$*
	cd $(SYNTH_DIR)/$* && $(call synth_cmd,$(TOP_$*),$(RTL_LIST_$*),$(SYNTH_DIR)/$*) 2>&1 | tee synth.log

# Solver model against SciPy's double-precision eigenpairs on synthesized loops
ACCURACY_LOOPS ?= 200
ACCURACY_DIR := $(BUILD)/accuracy

.PHONY: accuracy
accuracy: $(MODEL_LIB)
	@mkdir -p $(ACCURACY_DIR)
	python3 $(ROOT)/scripts/accuracy/gmb_slv_accuracy.py --library $(MODEL_LIB) \
		--loops $(ACCURACY_LOOPS) | tee $(ACCURACY_DIR)/accuracy.log

# The accuracy loops on the RTL solver in its unit testbench, bit-exact
# against the model, which is how the accuracy figure is tied to the RTL
ACCURACY_CASES := $(ROOT)/dv/tests/cases/slv_accuracy_loops.txt
ACCURACY_RTL_TIMEOUT ?= 3600

.PHONY: accuracy-rtl
accuracy-rtl: $(MODEL_LIB)
	@mkdir -p $(ACCURACY_DIR)/rtl
	@cd $(ACCURACY_DIR)/rtl && timeout $(ACCURACY_RTL_TIMEOUT) \
		$(call sim_unit_cmd,$(ROOT)/dv/unit/slv/unit.f,tb_slv,1,$(MODEL_LIB)) \
		+ACCURACY=$$(grep -c -v '^#' $(ACCURACY_CASES)) +ACCURACY_CASES=$(ACCURACY_CASES) \
		> sim.log 2>&1; echo $$? > sim.exit
	@grep -h 'GMB-SLV-ACCURACY' $(ACCURACY_DIR)/rtl/sim.log || true
	@$(call judge,$(ACCURACY_DIR)/rtl/sim.log,$(ACCURACY_DIR)/rtl/sim.exit,$(ACCURACY_DIR)/rtl/sim.result)
	@cat $(ACCURACY_DIR)/rtl/sim.result; [[ "$$(cat $(ACCURACY_DIR)/rtl/sim.result)" == passed ]]

# Deliberate RTL faults, each run on a copy
mutants:
	$(ROOT)/scripts/mutants/run.sh

# Gate level: each build's synthesized netlist runs one top-level test, and
# both netlists leave reset from unknown values with every control output known
GATE_DIR := $(BUILD)/gate
GATE_TEST ?= smoke
GATE_RESULTS := $(foreach build,$(BUILDS),$(GATE_DIR)/$(build)/$(GATE_TEST).result) $(GATE_DIR)/reset_x.result
GATE_NETLISTS := $(foreach build,$(BUILDS),$(SYNTH_DIR)/$(build)/$(TOP_$(build)).v)

.PHONY: gate gate-results
gate:
	@$(MAKE) --no-print-directory synth
	@$(MAKE) --no-print-directory gate-results gate-results-vec

gate-results: $(GATE_RESULTS)
	@$(MAKE) --no-print-directory test-summary RESULTS="$^"

# The vectoring block runs its own smoke test and reset check on its netlist.
# make gate-vec takes it alone.
GATE_TEST_vec ?= vec_smoke
GATE_RESULTS_vec := $(GATE_DIR)/vec/$(GATE_TEST_vec).result $(GATE_DIR)/reset_x_vec.result

.PHONY: gate-vec gate-results-vec
gate-vec:
	@$(MAKE) --no-print-directory synth-vec
	@$(MAKE) --no-print-directory gate-results-vec

gate-results-vec: $(GATE_RESULTS_vec)
	@$(MAKE) --no-print-directory test-summary RESULTS="$^"

$(GATE_DIR)/vec/$(GATE_TEST_vec).result: MODEL_LIB := $(VEC_MODEL_LIB)
$(GATE_DIR)/vec/$(GATE_TEST_vec).result: $(VEC_MODEL_LIB) FORCE
	@mkdir -p $(@D) && rm -f $@
	@cd $(@D) && timeout 1800 $(call sim_gate_cmd,$(ROOT)/rtl/vec/gmb_vec_pkg.sv $(SYNTH_DIR)/vec/$(TOP_vec).v \
		-F $(TB_LIST_vec),$(TB_TOP_vec),--seed 1 +TEST=$(GATE_TEST_vec) $(TB_PLUSARGS_$(GATE_TEST_vec))) \
		> $(GATE_TEST_vec).log 2>&1; echo $$? > $(GATE_TEST_vec).exit
	@$(call judge,$(@D)/$(GATE_TEST_vec).log,$(@D)/$(GATE_TEST_vec).exit,$@)

$(GATE_DIR)/reset_x_vec.result: MODEL_LIB :=
$(GATE_DIR)/reset_x_vec.result: FORCE
	@mkdir -p $(@D) && rm -f $@
	@cd $(@D) && timeout 1800 $(call sim_gate_cmd,$(ROOT)/rtl/vec/gmb_vec_pkg.sv $(SYNTH_DIR)/vec/$(TOP_vec).v \
		$(ROOT)/dv/unit/reset_x_vec/tb_reset_x_vec.sv,tb_reset_x_vec) > reset_x_vec.log 2>&1; \
		echo $$? > reset_x_vec.exit
	@$(call judge,$(@D)/reset_x_vec.log,$(@D)/reset_x_vec.exit,$@)

$(GATE_DIR)/%/$(GATE_TEST).result: $(MODEL_LIB) FORCE
	@mkdir -p $(@D) && rm -f $@
	@cd $(@D) && timeout 1800 $(call sim_gate_cmd,$(SYNTH_DIR)/$*/$(TOP_$*).v -F $(TB_LIST),$(TB_TOP),\
		$(TB_DEFINES_$*) +TEST=$(GATE_TEST) +SEED=1) > $(GATE_TEST).log 2>&1; echo $$? > $(GATE_TEST).exit
	@$(call judge,$(@D)/$(GATE_TEST).log,$(@D)/$(GATE_TEST).exit,$@)

$(GATE_DIR)/reset_x.result: FORCE
	@mkdir -p $(@D) && rm -f $@
	@cd $(@D) && timeout 1800 $(call sim_gate_cmd,$(GATE_NETLISTS) $(addprefix $(ROOT)/dv/unit/reset_x/,\
		tb_reset_x_build.sv tb_reset_x.sv),tb_reset_x) > reset_x.log 2>&1; echo $$? > reset_x.exit
	@$(call judge,$(@D)/reset_x.log,$(@D)/reset_x.exit,$@)

# Layout, unit by unit from syn/config.mk, after synthesis of both builds.
# make pnr-BUILD-UNIT lays out one unit from the netlist already there, and
# make pnr-report reads the layouts in place.
PNR_DIR := $(BUILD)/pnr
PNR_UNITS := $(patsubst gmb_%,%,$(UNIT_MODULES))
PNR_CORES ?= 2
PNR_RESULTS := $(foreach build,$(BUILDS),$(foreach unit,$(PNR_UNITS),$(PNR_DIR)/$(build)/$(unit)/layout.exit))

# make pnr is the release's sign-off of every block: synthesis of both
# equalizer builds and the vectoring block, layout of every unit, the sign-off
# tables, equivalence of each routed unit with its RTL, and the gate-level runs
# of each netlist. Every step runs even where one before it failed, and the
# last lines name each step that failed.
PNR_STEPS := pnr-report pnr-report-vec pnr-eq pnr-eq-vec gate-results gate-results-vec

pnr:
	@$(MAKE) --no-print-directory synth
	@# a layout that fails is judged by the sign-off table that follows
	@$(MAKE) --no-print-directory -k pnr-layouts pnr-layouts-vec || true
	@failed=""; \
	for step in $(PNR_STEPS); do \
		$(MAKE) --no-print-directory -k $$step || failed="$$failed $$step"; \
	done; \
	if [[ -n "$$failed" ]]; then echo "sign-off failed in:$$failed"; exit 1; fi; \
	echo "sign-off passed: every unit laid out and proved, both gate-level runs of each netlist passed"

.PHONY: pnr-layouts pnr-report
pnr-layouts: $(PNR_RESULTS)

pnr-report:
	python3 $(ROOT)/scripts/pnr/gmb_pnr_report.py $(PNR_DIR) --builds $(BUILDS) --units $(PNR_UNITS) \
		| tee $(PNR_DIR)/summary.txt

define pnr_rule
.PHONY: pnr-$(1)-$(2)
pnr-$(1)-$(2): $(PNR_DIR)/$(1)/$(2)/layout.exit

$(PNR_DIR)/$(1)/$(2)/layout.exit: FORCE
	@rm -rf $$(@D) && mkdir -p $$(@D)
	@cd $$(@D) && $$(call pnr_cmd,$(1),$(2)) > layout.log 2>&1; echo $$$$? > layout.exit
endef

$(foreach build,$(BUILDS),$(foreach unit,$(PNR_UNITS),$(eval $(call pnr_rule,$(build),$(unit)))))

# The vectoring block is laid out by instance, each parameter set apart:
# make pnr-vec after make synth-vec, or make pnr-vec-UNIT for one
PNR_UNITS_vec := us_buffer ds_buffer us_matrix ds_matrix us_coef ds_coef update ctl
PNR_RESULTS_vec := $(foreach unit,$(PNR_UNITS_vec),$(PNR_DIR)/vec/$(unit)/layout.exit)

.PHONY: pnr-vec pnr-layouts-vec pnr-report-vec pnr-eq-vec
pnr-vec: synth-vec
	@$(MAKE) --no-print-directory pnr-layouts-vec
	@$(MAKE) --no-print-directory pnr-report-vec
	@$(MAKE) --no-print-directory -k pnr-eq-vec

pnr-layouts-vec: $(PNR_RESULTS_vec)

pnr-report-vec:
	python3 $(ROOT)/scripts/pnr/gmb_pnr_report.py $(PNR_DIR) --builds vec --units $(PNR_UNITS_vec) \
		| tee $(PNR_DIR)/summary_vec.txt

$(foreach unit,$(PNR_UNITS_vec),$(eval $(call pnr_rule,vec,$(unit))))

# Equivalence of a routed unit with its RTL: make eq-BUILD-UNIT after its
# layout. The reference takes the parameters that the core gives the unit.
EQ_DIR := $(BUILD)/eq
EQ_PARAMS_cpe := NUM_LINES=1 LOG2N_MAX=14 SAMPLES_PER_BEAT=2 MULTS=8 LANES=8 DESC_DEPTH=8
EQ_PARAMS_lc := NUM_LINES=4 LOG2N_MAX=13 SAMPLES_PER_BEAT=1 MULTS=16 LANES=16 DESC_DEPTH=8
EQ_UNIT_PARAMS_afe_fifo := NUM_LINES SAMPLES_PER_BEAT
EQ_UNIT_PARAMS_frm_timing := NUM_LINES LOG2N_MAX SAMPLES_PER_BEAT
EQ_UNIT_PARAMS_frm_buffer := NUM_LINES LOG2N_MAX
EQ_UNIT_PARAMS_teq := NUM_LINES SAMPLES_PER_BEAT MULTS
EQ_UNIT_PARAMS_cor := NUM_LINES LOG2N_MAX SAMPLES_PER_BEAT LANES
EQ_UNIT_PARAMS_slv := NUM_LINES
EQ_UNIT_PARAMS_trk := NUM_LINES LOG2N_MAX SAMPLES_PER_BEAT
EQ_UNIT_PARAMS_feq := NUM_LINES LOG2N_MAX DESC_DEPTH
EQ_UNIT_PARAMS_ctl := NUM_LINES LOG2N_MAX SAMPLES_PER_BEAT
eq_params = $(filter $(addsuffix =%,$(EQ_UNIT_PARAMS_$(2))),$(EQ_PARAMS_$(1)))

define eq_rule
.PHONY: eq-$(1)-$(2)
eq-$(1)-$(2):
	@mkdir -p $(EQ_DIR)/$(1)/$(2)
	@cd $(EQ_DIR)/$(1)/$(2) && start=$$$$(date +%s) && \
		{ ( $$(call eq_cmd,gmb_$(2),$$(call eq_params,$(1),$(2)),$(PNR_DIR)/$(1)/$(2)/results/asap7/$(1)_$(2)/base/6_final.v,$(RTL_LIST_$(1))) ) \
		> eq.log 2>&1; echo $$$$? > eq.exit; } ; \
		echo "$(1) $(2): exit $$$$(cat eq.exit) after $$$$(( $$$$(date +%s) - start )) s" | tee eq.summary; \
		[[ "$$$$(cat eq.exit)" == 0 ]]
endef

$(foreach build,$(BUILDS),$(foreach unit,$(PNR_UNITS),$(eval $(call eq_rule,$(build),$(unit)))))

.PHONY: pnr-eq
pnr-eq: $(foreach build,$(BUILDS),$(foreach unit,$(PNR_UNITS),eq-$(build)-$(unit)))

# The vectoring units against their RTL, each with its instance's parameters.
# The netlist's module of a unit is found by its instance, as in syn/config.mk.
EQ_MODULE_vec_us_buffer := gmb_vec_buffer
EQ_MODULE_vec_ds_buffer := gmb_vec_buffer
EQ_MODULE_vec_us_matrix := gmb_vec_matrix
EQ_MODULE_vec_ds_matrix := gmb_vec_matrix
EQ_MODULE_vec_us_coef := gmb_vec_coef
EQ_MODULE_vec_ds_coef := gmb_vec_coef
EQ_MODULE_vec_update := gmb_vec_update
EQ_MODULE_vec_ctl := gmb_vec_ctl
EQ_PARAMS_vec_us_buffer := PART_WIDTH=32 USER_WIDTH=21 HAS_REF=1
EQ_PARAMS_vec_ds_buffer := PART_WIDTH=16 USER_WIDTH=16 HAS_REF=0
EQ_PARAMS_vec_us_matrix := PART_WIDTH=32 USER_WIDTH=21 UPSTREAM=1
EQ_PARAMS_vec_ds_matrix := PART_WIDTH=16 USER_WIDTH=16 UPSTREAM=0
EQ_PARAMS_vec_us_coef := UPSTREAM=1
EQ_PARAMS_vec_ds_coef := UPSTREAM=0
vec_netlist_module = $(shell awk '$$1 ~ /^gmb_vec_/ && $$2 == "u_$(1)" {print $$1}' $(SYNTH_DIR)/vec/$(TOP_vec).v)

define eq_vec_rule
.PHONY: eq-vec-$(1)
eq-vec-$(1):
	@mkdir -p $(EQ_DIR)/vec/$(1)
	@cd $(EQ_DIR)/vec/$(1) && start=$$$$(date +%s) && \
		{ ( $$(call eq_cmd,$(EQ_MODULE_vec_$(1)),$(EQ_PARAMS_vec_$(1)),$(PNR_DIR)/vec/$(1)/results/asap7/vec_$(1)/base/6_final.v,$(RTL_LIST_vec),$$(call vec_netlist_module,$(1))) ) \
		> eq.log 2>&1; echo $$$$? > eq.exit; } ; \
		echo "vec $(1): exit $$$$(cat eq.exit) after $$$$(( $$$$(date +%s) - start )) s" | tee eq.summary; \
		[[ "$$$$(cat eq.exit)" == 0 ]]
endef

$(foreach unit,$(PNR_UNITS_vec),$(eval $(call eq_vec_rule,$(unit))))

pnr-eq-vec: $(foreach unit,$(PNR_UNITS_vec),eq-vec-$(unit))

tool-versions:
	@$(tool_versions_cmd)

clean:
	rm -rf $(BUILD)

.PHONY: FORCE
FORCE:

# Lock time and phase error of the pilot loop, on the reference model alone,
# because a hundred symbols at N = 16,384 are too slow for the simulator
.PHONY: lock
lock: $(MODEL_LIB)
	python3 $(ROOT)/dv/unit/trk/lock.py $(MODEL_LIB)

# Lock time and phase error of the RTL at the largest sizes, outside CI. A run
# is 16 million cycles, so it gets a longer time limit than the CI tests.
TRACK_FULL_TIMEOUT ?= 2400
TRACK_FULL_cpe := $(TESTS_TRACK_FULL_CPE)
TRACK_FULL_lc := $(TESTS_TRACK_FULL_LC)
TRACK_FULL_RESULTS := $(foreach build,$(BUILDS),$(foreach entry,$(TRACK_FULL_$(build)),\
	$(TEST_DIR)/$(build)/$(call test_name,$(entry))-$(call test_seed,$(entry)).result))
$(foreach build,$(BUILDS),$(foreach entry,$(TRACK_FULL_$(build)),\
	$(eval $(call top_test_rule,$(build),$(call test_name,$(entry)),$(call test_seed,$(entry)),$(TRACK_FULL_TIMEOUT)))))

.PHONY: track-full
track-full: $(TRACK_FULL_RESULTS)
	@for result in $^; do \
		name=$${result#$(TEST_DIR)/}; grep -h '^GMB-TRK ' $${result%.result}.log | sed "s|^|$${name%.result}: |"; \
	done | tee $(TEST_DIR)/track-full.txt
	@$(MAKE) --no-print-directory test-summary RESULTS="$^"

# Line and branch coverage of the RTL over the top-level tests, in Verilator
COV_DIR := $(BUILD)/coverage
COV_SOURCES := $(wildcard $(ROOT)/rtl/*.f $(ROOT)/rtl/*/*.f $(ROOT)/rtl/*/*.sv \
	$(ROOT)/dv/chk/* $(ROOT)/dv/tb/* $(ROOT)/dv/vec/*.f $(ROOT)/dv/vec/tb/* $(ROOT)/dv/coverage/*.sv)
# The vectoring block keeps its units in one folder, so the report splits
# rtl/vec by the instance under the top and names each unit vec/NAME.
COV_BUILDS := $(BUILDS) vec
COV_UNITS := frm teq cor slv trk feq ctl common top \
	vec/buffer vec/matrix vec/coef vec/update vec/ctl
# The run-once code holds one call per counter, about 15,000 in one function,
# which takes the compiler minutes at -O1. We build it at -O0, since it runs once.
COV_VERILATOR := verilator $(ROOT)/lint/verilator.vlt --binary --timing --assert -Wno-fatal \
	--x-assign unique --x-initial unique --coverage-line -j $(JOBS) \
	-MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_GLOBAL=-O1 -MAKEFLAGS OPT_SLOW=-O0
COV_DEFINE_cpe := +define+GMB_BUILD_CPE
COV_DEFINE_lc := +define+GMB_BUILD_LC
# The vectoring testbench gets the monitors of its cover points, bound to its units
COV_EXTRA_vec := $(addprefix $(ROOT)/dv/coverage/gmb_vec_cover_,buffer.sv coef.sv update.sv)
COV_RESULTS := $(foreach build,$(COV_BUILDS),$(foreach entry,$(TESTS_$(build)),\
	$(COV_DIR)/$(build)/$(call test_name,$(entry))-$(call test_seed,$(entry)).result))
COV_DATA := $(COV_RESULTS:.result=.dat)
# Counting makes Verilator several times slower than the simulator, so the
# longest tracking runs need more than the simulator's time limit.
COV_TIMEOUT ?= 1200
COV_LOGS := $(COV_RESULTS:.result=.log)

# The models take minutes to build, so CI names them first to start them early.
.PHONY: coverage coverage-models
coverage-models: $(foreach build,$(COV_BUILDS),$(COV_DIR)/$(build)/obj/Vtb_top)

# A run without its data or log fails the whole report, so no test drops out
# unseen, unless the run is a listed known failure, which the report names.
# A failed run that left its data still counts in the figures.
coverage: $(COV_RESULTS)
	@rm -f $(COV_DIR)/merged.dat $(COV_DIR)/report.txt
	@status=0; missing=0; \
	$(MAKE) --no-print-directory test-summary RESULTS="$(COV_RESULTS)" \
		REQUIRED="$(foreach build,$(COV_BUILDS),$(if $(TESTS_$(build)),,$(build)))" \
		SUMMARY=$(COV_DIR)/summary.txt || status=1; \
	data=(); \
	for file in $(COV_DATA); do \
		name=$${file#$(BUILD)/}; name=$${name%.dat}; \
		if [[ -s $$file ]]; then data+=("$$file"); \
		elif awk -v name="$$name" '$$1 == name { found = 1 } END { exit !found }' $(KNOWN_FAILURES); then \
			echo "coverage input missing for a known failure, left out of the figures: $$name"; \
		else echo "coverage input missing: $${file#$(ROOT)/}"; missing=1; fi; \
	done; \
	for file in $(COV_LOGS); do \
		[[ -s $$file ]] || { echo "coverage input missing: $${file#$(ROOT)/}"; missing=1; }; \
	done; \
	if [[ $$missing == 0 ]]; then \
		verilator_coverage --write $(COV_DIR)/merged.dat "$${data[@]}" || missing=1; \
	fi; \
	if [[ $$missing == 0 ]]; then \
		python3 $(ROOT)/scripts/coverage/gmb_coverage_report.py $(COV_DIR)/merged.dat --root $(ROOT) \
			--units $(COV_UNITS) --split vec=$(TOP_vec) --exclusions $(ROOT)/dv/coverage/exclusions \
			--uncovered $(COV_DIR)/uncovered.txt --cover-points $(ROOT)/dv/coverage/cover_points \
			--logs $(COV_LOGS) > $(COV_DIR)/report.txt || status=1; \
		cat $(COV_DIR)/report.txt; \
	else \
		echo "COVERAGE FAILED: inputs missing"; status=1; \
	fi; \
	exit $$status

# Every build's model is named Vtb_top, whatever its testbench top.
define coverage_model_rule
$(COV_DIR)/$(1)/obj/Vtb_top: $(MODEL_LIB_$(1)) $(COV_SOURCES)
	@mkdir -p $(COV_DIR)/$(1)
	cd $(COV_DIR)/$(1) && $(COV_VERILATOR) -Mdir obj -o Vtb_top -F $(RTL_LIST_$(1)) -F $(MEM_SIM_LIST) \
		-F $(call chk_list,$(1)) -F $(call tb_list,$(1)) $(COV_EXTRA_$(1)) --top-module $(call tb_top,$(1)) \
		$(COV_DEFINE_$(1)) $(MODEL_LIB_$(1)) -LDFLAGS -Wl$(comma)-rpath$(comma)$(dir $(MODEL_LIB_$(1))) \
		> build.log 2>&1 || { tail -n 40 build.log; exit 1; }
endef

$(foreach build,$(COV_BUILDS),$(eval $(call coverage_model_rule,$(build))))

define coverage_test_rule
$(COV_DIR)/$(1)/$(2)-$(3).result: $(COV_DIR)/$(1)/obj/Vtb_top FORCE
	@rm -f $$@ $$(@:.result=.dat)
	@cd $$(@D) && timeout $(COV_TIMEOUT) ./obj/Vtb_top +TEST=$(2) +SEED=$(3) $$(TB_PLUSARGS_$(2)) \
		+verilator+rand+reset+2 +verilator+seed+$(3) +verilator+coverage+file+$(2)-$(3).dat \
		> $(2)-$(3).log 2>&1; echo $$$$? > $(2)-$(3).exit
	@$$(call judge,$(COV_DIR)/$(1)/$(2)-$(3).log,$(COV_DIR)/$(1)/$(2)-$(3).exit,$$@)
endef

$(foreach build,$(COV_BUILDS),$(foreach entry,$(TESTS_$(build)),\
	$(eval $(call coverage_test_rule,$(build),$(call test_name,$(entry)),$(call test_seed,$(entry))))))

# Formal proofs, one set per folder of dv/formal with exactly one .sby file.
# A set passes only if sby exits 0 and every task of it ends in PASS, so a
# time-out, an error or an undecided proof fails it.
FORMAL_DIR := $(BUILD)/formal
FORMAL_SETS := $(sort $(notdir $(patsubst %/,%,$(wildcard $(ROOT)/dv/formal/*/))))
FORMAL_RESULTS := $(foreach set,$(FORMAL_SETS),$(FORMAL_DIR)/$(set).result)
FORMAL_TIMEOUT ?= 900

.PHONY: formal
formal: $(FORMAL_RESULTS)
	@[[ -n "$(FORMAL_SETS)" ]] || { echo "no proof sets in dv/formal"; exit 1; }
	@$(MAKE) --no-print-directory test-summary RESULTS="$^" SUMMARY=$(FORMAL_DIR)/summary.txt

$(FORMAL_DIR)/%.result: FORCE
	@mkdir -p $(@D) && rm -f $@
	@jobs=($(wildcard $(ROOT)/dv/formal/$*/*.sby)); \
	if [[ $${#jobs[@]} != 1 ]]; then \
		echo "dv/formal/$* holds $${#jobs[@]} .sby files, not one" > $(FORMAL_DIR)/$*.log; echo 2 > $(FORMAL_DIR)/$*.exit; \
	else \
		cd $(ROOT)/dv/formal/$* && timeout $(FORMAL_TIMEOUT) sby -f --prefix $(FORMAL_DIR)/$* $${jobs[0]##*/} \
			> $(FORMAL_DIR)/$*.log 2>&1; echo $$? > $(FORMAL_DIR)/$*.exit; \
	fi
	@done=$$(grep -c 'DONE (' $(FORMAL_DIR)/$*.log); passed=$$(grep -c 'DONE (PASS' $(FORMAL_DIR)/$*.log); \
	if [[ "$$(cat $(FORMAL_DIR)/$*.exit)" == 0 && $$done -gt 0 && $$done == $$passed ]]; \
	then echo passed > $@; else echo "failed (exit $$(cat $(FORMAL_DIR)/$*.exit), $$passed of $$done tasks passed)" > $@; fi
