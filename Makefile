# ----------------------------------------------------------------------------
# Makefile : lint, test, elaboration, synthesis and layout
# ----------------------------------------------------------------------------

SHELL       := bash
.SHELLFLAGS := -eu -o pipefail -c

include tools/tools.mk

BUILD := build
NPROC := $(shell nproc)

# ============================================================================
# Design
# ============================================================================

TOP          := kg_top
TOP_SOURCE   := rtl/top/kg_top.sv
TOP_LIST     := rtl/kg_top.f
COMMON_LIST  := rtl/common/common.f
MACRO_DIR    := rtl/common/macros
WAIVERS      := rtl/lint_waivers.vlt
CONSTRAINTS  := syn/constraints.sdc
LAYOUT_CONFIG := syn/config.mk
CLOCKS       := core_clk adc_clk

# RAM macros with own simulation models, found by module name in MACRO_DIR
MACRO_MODULES := $(sort $(shell sed -n 's/^[[:space:]]*module[[:space:]]\+\(fake[A-Za-z0-9_]*\).*/\1/p' \
	rtl/common/macros/*.sv 2>/dev/null))

# Shipped builds: name, NUM_CHANNELS, NUM_ENGINES, NUM_LANES, FFT_MAX_POINTS
BUILDS := \
	default:128:2:8:16384 \
	ch16:16:2:8:16384 \
	eng1:128:1:8:16384 \
	eng4:128:4:8:16384 \
	lanes4:128:2:4:16384 \
	fft4096:128:2:8:4096 \
	layout:32:1:8:4096

build_entry  = $(filter $(1):%,$(BUILDS))
build_field  = $(word $(2),$(subst :, ,$(call build_entry,$(1))))
build_params = NUM_CHANNELS=$(call build_field,$(1),2) \
	NUM_ENGINES=$(call build_field,$(1),3) \
	NUM_LANES=$(call build_field,$(1),4) \
	FFT_MAX_POINTS=$(call build_field,$(1),5)
BUILD_NAMES := $(foreach entry,$(BUILDS),$(word 1,$(subst :, ,$(entry))))

# Unit tops linted on their own: module=list[+list..], after the common list
LINT_UNIT_TOPS := \
	kg_acq_accum=rtl/acq/acq_search.f \
	kg_acq_peak=rtl/acq/acq_search.f \
	kg_acq_cache=rtl/acq/acq_search.f \
	tb_acq_fft_lint=rtl/acq/acq_fft.f+dv/unit/acq_fft/lint.f

unit_module = $(word 1,$(subst =, ,$(1)))
unit_lists  = $(COMMON_LIST) $(subst +, ,$(word 2,$(subst =, ,$(1))))
unit_entry  = $(filter $(1)=%,$(LINT_UNIT_TOPS))
UNIT_MODULES := $(foreach entry,$(LINT_UNIT_TOPS),$(call unit_module,$(entry)))

# Fails on a missing file list
check_lists = for list in $(1); do \
	if [ ! -f "$$list" ]; then echo "missing file list: $$list"; exit 1; fi; \
	done

top_present = [ -f $(TOP_SOURCE) ]
top_absent_note = echo "$(TOP_SOURCE) is not present: $(1) of $(TOP) not run"

.PHONY: all lint test elab synth synth-unit model pnr mutants clean
all: lint test elab

# ============================================================================
# Lint
# ============================================================================

LINT_BUILD_JOBS := $(addprefix lint-build-,$(BUILD_NAMES))
LINT_UNIT_JOBS  := $(addprefix lint-unit-,$(UNIT_MODULES))
LINT_JOBS       := $(LINT_BUILD_JOBS) $(LINT_UNIT_JOBS)

lint:
	@if [ -z "$(UNIT_MODULES)" ] && ! $(top_present); then \
		echo "lint: neither $(TOP_SOURCE) nor a unit top is present"; exit 1; fi
	@$(MAKE) --no-print-directory -k -j$(NPROC) --output-sync=target lint-jobs \
		|| { echo "lint: FAILED"; exit 1; }

.PHONY: lint-jobs $(LINT_JOBS)
lint-jobs: $(LINT_JOBS)
	@echo "lint: passed"

$(LINT_BUILD_JOBS): lint-build-%:
	@if ! $(top_present); then $(call top_absent_note,lint $*); exit 1; fi; \
	$(call check_lists,$(TOP_LIST)); \
	echo "lint $(TOP) build $*: $(call build_params,$*)"; \
	verilator --lint-only --quiet -Wall --top-module $(TOP) \
		$(addprefix -G,$(call build_params,$*)) $(WAIVERS) -f $(TOP_LIST) -y $(MACRO_DIR); \
	slang --quiet -Werror --top $(TOP) \
		$(addprefix -G ,$(call build_params,$*)) -f $(TOP_LIST) -y $(MACRO_DIR)

$(LINT_UNIT_JOBS): lint-unit-%:
	@$(call check_lists,$(call unit_lists,$(call unit_entry,$*))); \
	echo "lint unit $*"; \
	verilator --lint-only --quiet -Wall --top-module $* $(WAIVERS) \
		$(addprefix -f ,$(call unit_lists,$(call unit_entry,$*))) -y $(MACRO_DIR); \
	slang --quiet -Werror --top $* \
		$(addprefix -f ,$(call unit_lists,$(call unit_entry,$*))) -y $(MACRO_DIR)

# ============================================================================
# Tests
# ============================================================================

TESTS ?=
TEST_TIMEOUT ?= 1200

export SIM SIM_FLAGS SIM_FILELIST SIM_TOP SIM_SEED SIM_PARAM SIM_RANDOM_STATE SIM_STATUS SIM_BUILD_ERROR
export TESTS TEST_TIMEOUT

test:
	@TEST_JOBS=$(NPROC) dv/run_tests.sh

test-unit-%:
	@$(MAKE) --no-print-directory test TESTS='^$*_'

# ============================================================================
# Elaboration check
# ============================================================================

ELAB_DIR  := $(BUILD)/elab
ELAB_UNIT_JOBS := $(addprefix elab-unit-,$(UNIT_MODULES))
ELAB_JOBS      := elab-top $(ELAB_UNIT_JOBS)

elab:
	@if [ -z "$(UNIT_MODULES)" ] && ! $(top_present); then \
		echo "elab: neither $(TOP_SOURCE) nor a unit top is present"; exit 1; fi
	@mkdir -p $(ELAB_DIR)
	@$(MAKE) --no-print-directory -k -j$(NPROC) --output-sync=target elab-jobs \
		|| { echo "elab: FAILED"; exit 1; }

.PHONY: elab-jobs $(ELAB_JOBS)
elab-jobs: $(ELAB_JOBS)
	@echo "elab: no latch, combinational loop, undriven or multiply driven net"

elab-top:
	@if ! $(top_present); then $(call top_absent_note,elab); exit 1; fi; \
	$(call check_lists,$(TOP_LIST)); \
	echo "elab $(TOP) build default"; \
	$(call ELAB_CMD,$(TOP),$(TOP_LIST),$(call build_params,default),$(MACRO_MODULES),$(MACRO_DIR)) \
		> $(ELAB_DIR)/$(TOP).log 2>&1 || { cat $(ELAB_DIR)/$(TOP).log; exit 1; }

$(ELAB_UNIT_JOBS): elab-unit-%:
	@$(call check_lists,$(call unit_lists,$(call unit_entry,$*))); \
	echo "elab unit $*"; \
	$(call ELAB_CMD,$*,$(call unit_lists,$(call unit_entry,$*)),,$(MACRO_MODULES),$(MACRO_DIR)) \
		> $(ELAB_DIR)/$*.log 2>&1 || { cat $(ELAB_DIR)/$*.log; exit 1; }

# ============================================================================
# Synthesis and layout (outside CI)
# ============================================================================

SYNTH_DIR := $(BUILD)/synth
PNR_DIR   := $(BUILD)/pnr
PNR_TOP   ?= $(TOP)
PNR_LIST  ?= $(TOP_LIST)
PNR_BUILD ?= layout
PNR_FINAL  = results/asap7/$(PNR_TOP)/base/6_final.v
PNR_REPORT = $(PNR_DIR)/reports/asap7/$(PNR_TOP)/base

synth:
	@$(call check_lists,$(TOP_LIST))
	@rm -rf $(SYNTH_DIR) && mkdir -p $(SYNTH_DIR)
	@echo "synthesis of $(TOP) build default into $(SYNTH_DIR)"
	@$(call SYNTH_CMD,$(TOP),$(TOP_LIST),$(call build_params,default),$(SYNTH_DIR),$(CONSTRAINTS)) \
		|| { tail -40 $(SYNTH_DIR)/synth.log; exit 1; }
	@$(call SYNTH_SLACK,$(SYNTH_DIR))

# One unit alone, for example
#   make synth-unit UNIT=kg_loop UNIT_LISTS=rtl/loop/loop.f
UNIT           ?=
UNIT_LISTS     ?=
UNIT_PARAMS    ?=
UNIT_RESETS    ?= rst_n
UNIT_SDC       := syn/unit.sdc
UNIT_SYNTH_DIR  = $(BUILD)/synth_$(UNIT)

synth-unit: RESET_PORTS = $(UNIT_RESETS)
synth-unit:
	@if [ -z "$(UNIT)" ] || [ -z "$(UNIT_LISTS)" ]; then \
		echo "synth-unit: UNIT and UNIT_LISTS must be given"; exit 1; fi
	@$(call check_lists,$(COMMON_LIST) $(UNIT_LISTS))
	@rm -rf $(UNIT_SYNTH_DIR) && mkdir -p $(UNIT_SYNTH_DIR)
	@printf -- '-f %s\n' $(COMMON_LIST) $(UNIT_LISTS) > $(UNIT_SYNTH_DIR)/unit.f
	@echo "synthesis of $(UNIT) alone into $(UNIT_SYNTH_DIR)"
	@$(call SYNTH_CMD,$(UNIT),$(UNIT_SYNTH_DIR)/unit.f,$(UNIT_PARAMS),$(UNIT_SYNTH_DIR),$(UNIT_SDC)) \
		|| { tail -40 $(UNIT_SYNTH_DIR)/synth.log; exit 1; }
	@if grep -q 'SDC-002' $(UNIT_SYNTH_DIR)/synth.log; then \
		grep 'SDC-002' $(UNIT_SYNTH_DIR)/synth.log; echo "synth-unit: constraint lines not applied"; exit 1; fi
	@$(call SYNTH_SLACK,$(UNIT_SYNTH_DIR))

# NumPy cross-checks of the C reference model (outside CI)
model:
	@mkdir -p $(BUILD)/model
	@python3 dv/model/check_model.py --build $(BUILD)/model
	@python3 dv/model/check_channel.py --build $(BUILD)/model

pnr:
	@$(call check_lists,$(PNR_LIST))
	@rm -rf $(PNR_DIR) && mkdir -p $(PNR_DIR)/synth
	@echo "synthesis of $(PNR_TOP) build $(PNR_BUILD) into $(PNR_DIR)/synth"
	@$(call SYNTH_CMD,$(PNR_TOP),$(PNR_LIST),$(if $(filter $(TOP),$(PNR_TOP)),$(call build_params,$(PNR_BUILD))),$(PNR_DIR)/synth,$(CONSTRAINTS)) \
		|| { tail -40 $(PNR_DIR)/synth/synth.log; exit 1; }
	@$(call SYNTH_SLACK,$(PNR_DIR)/synth)
	@echo "layout of $(PNR_TOP) in $(PNR_DIR)"
	@DESIGN_NAME=$(PNR_TOP) $(call PNR,$(LAYOUT_CONFIG),$(PNR_DIR),$(PNR_DIR)/synth/$(PNR_TOP).v) \
		> $(PNR_DIR)/layout.log 2>&1 || { tail -40 $(PNR_DIR)/layout.log; exit 1; }
	@grep -E '^(tns|wns|worst slack|(setup|hold|max [a-z]+) violation count)' $(PNR_REPORT)/6_finish.rpt
	@echo "router DRC violations: $$(grep -c 'violation type' $(PNR_REPORT)/5_route_drc.rpt || true)"
	@echo "equivalence of the routed netlist against the RTL"
	@$(call EQ_JOB,$(PNR_DIR)/equivalence.yaml,$(PNR_TOP),synth/reference.v,$(PNR_FINAL),synth/stages,$(CLOCKS))
	@($(call EQ_CMD,$(PNR_DIR),equivalence.yaml)) > $(PNR_DIR)/equivalence.log 2>&1 \
		|| { tail -5 $(PNR_DIR)/equivalence.log; exit 1; }
	@tail -1 $(PNR_DIR)/equivalence.log
	@setup=$$(sed -n 's/^setup violation count //p' $(PNR_REPORT)/6_finish.rpt); \
	hold=$$(sed -n 's/^hold violation count //p' $(PNR_REPORT)/6_finish.rpt); \
	drc=$$(grep -c 'violation type' $(PNR_REPORT)/5_route_drc.rpt || true); \
	if [ -z "$$setup" ] || [ -z "$$hold" ]; then \
		echo "pnr: FAILED, no violation counts in 6_finish.rpt"; exit 1; fi; \
	if [ "$$setup" != 0 ] || [ "$$hold" != 0 ] || [ "$$drc" != 0 ]; then \
		echo "pnr: FAILED, $$setup setup, $$hold hold and $$drc DRC violations"; exit 1; fi; \
	echo "pnr: routed with no setup, hold or DRC violation, and equivalent"

# ============================================================================
# Mutants
# ============================================================================

mutants:
	@dv/mutants/run.sh

# ============================================================================
# Line and branch coverage
# ============================================================================

COVERAGE_DIR        := $(BUILD)/coverage
COVERAGE_TARGET     := 90
COVERAGE_EXCLUSIONS := dv/coverage_exclusions.txt
COVERAGE_PLAN       := doc/verification.rst
COVERAGE_TIMEOUT    := 3600
# The models are compiled without optimization. At -O1 the unit rows ran
# about seven times faster, but one file of the acquisition testbench's model
# took over 14 minutes of processor time to compile.
COVERAGE_FLAGS      := --binary --timing --assert --coverage-line --coverage-user \
	-Wno-fatal -Wno-lint -Wno-style -MAKEFLAGS OPT_FAST=-O0 dv/coverage.vlt
# Bound checkers and cover points that every coverage model compiles
COVERAGE_EXTRA_LISTS := dv/checkers/checkers.f dv/cover/cover.f
# The subset that fits CI. Each parameter set is a model of its own, about
# a minute of processor time to build, so every testbench runs the parameter
# set of its first row only. The top-level testbench keeps its tasks and
# functions as functions of their own, because inlined into one process
# it becomes one function too large to compile. It runs the rows below,
# the shortest in the simulator that reach the top and the ring, because
# its model ran two to ten times slower than the simulator. It is built at
# -O1, which cost half as much again to build and ran six times faster.
COVERAGE_ONE_BUILD   := all
COVERAGE_SKIP_TOPS   :=
COVERAGE_SPLIT_TOPS  := tb_top
COVERAGE_SPLIT_FLAGS := -fno-inline-funcs -Wno-IMPURE --output-split 20000 --output-split-cfuncs 2000 \
	-MAKEFLAGS OPT_FAST=-O1
COVERAGE_TOP_ROWS    := ^top_(register_map|sample_stats|resets|clock_stop|interrupts|load|time_pps|time_event|acq_raw_capture|acq_errors|channel_queue_retire)$$

.PHONY: coverage
coverage:
	@COVERAGE_DIR=$(COVERAGE_DIR) COVERAGE_TARGET=$(COVERAGE_TARGET) \
	COVERAGE_EXCLUSIONS=$(COVERAGE_EXCLUSIONS) COVERAGE_PLAN=$(COVERAGE_PLAN) \
	COVERAGE_FLAGS='$(COVERAGE_FLAGS)' COVERAGE_EXTRA_LISTS='$(COVERAGE_EXTRA_LISTS)' \
	COVERAGE_ONE_BUILD='$(COVERAGE_ONE_BUILD)' COVERAGE_SKIP_TOPS='$(COVERAGE_SKIP_TOPS)' \
	COVERAGE_SPLIT_TOPS='$(COVERAGE_SPLIT_TOPS)' COVERAGE_SPLIT_FLAGS='$(COVERAGE_SPLIT_FLAGS)' \
	COVERAGE_TOP_ROWS='$(COVERAGE_TOP_ROWS)' \
	COVERAGE_BUILD_TIMEOUT=$(COVERAGE_TIMEOUT) \
	COVERAGE_JOBS=$(NPROC) dv/coverage.sh

# ============================================================================
# Formal proofs at small sizes
# ============================================================================

FORMAL_DIR     := $(BUILD)/formal
FORMAL_TIMEOUT := 1800

.PHONY: formal
formal:
	@FORMAL_DIR=$(FORMAL_DIR) FORMAL_TIMEOUT=$(FORMAL_TIMEOUT) FORMAL_JOBS=$(NPROC) \
	formal/run_proofs.sh

clean:
	rm -rf $(BUILD)
