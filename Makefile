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

.PHONY: all lint test elab synth synth-unit model pnr pnr-unit mutants ci clean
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

synth:
	@$(call check_lists,$(TOP_LIST))
	@rm -rf $(SYNTH_DIR) && mkdir -p $(SYNTH_DIR)
	@echo "synthesis of $(TOP) build default into $(SYNTH_DIR)"
	@$(call SYNTH_CMD,$(TOP),$(TOP_LIST),$(call build_params,default),$(SYNTH_DIR),$(CONSTRAINTS)) \
		|| { tail -40 $(SYNTH_DIR)/synth.log; exit 1; }
	@if $(call SYNTH_SDC_REFUSED,$(SYNTH_DIR)); then \
		$(call SYNTH_SDC_LINES,$(SYNTH_DIR)); echo "synth: constraint lines not applied"; exit 1; fi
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
	@if $(call SYNTH_SDC_REFUSED,$(UNIT_SYNTH_DIR)); then \
		$(call SYNTH_SDC_LINES,$(UNIT_SYNTH_DIR)); echo "synth-unit: constraint lines not applied"; exit 1; fi
	@$(call SYNTH_SLACK,$(UNIT_SYNTH_DIR))

# NumPy cross-checks of the C reference model (outside CI)
model:
	@mkdir -p $(BUILD)/model
	@python3 dv/model/check_model.py --build $(BUILD)/model
	@python3 dv/model/check_channel.py --build $(BUILD)/model

# ----------------------------------------------------------------------------
# Layout, unit by unit
# ----------------------------------------------------------------------------

# Every unit of the layout build is synthesized alone against the unit
# constraints, laid out from the one layout configuration and compared with
# its RTL. Fields: module, file lists or files, parameters and reset ports
# (- for none), words joined by commas. The acquisition engine is taken as
# its sub-units, its clear tree at the larger of its two sizes and
# kg_acq_glue, which holds the rest of its own logic. The top's own logic is
# kg_load_select, a unit with no clock.
PNR_DIR      := $(BUILD)/pnr
PNR_BUILD    := layout
PNR_CHANNELS := $(call build_field,$(PNR_BUILD),2)
PNR_ENGINES  := $(call build_field,$(PNR_BUILD),3)
PNR_LANES    := $(call build_field,$(PNR_BUILD),4)
PNR_POINTS   := $(call build_field,$(PNR_BUILD),5)
PNR_CLIENTS  := $(shell echo $$(( $(PNR_ENGINES) + 1 )))
PNR_ACQ_LISTS := rtl/dfe/dfe.f,rtl/acq/acq.f

# Copies of the larger clear tree of kg_acq, as kg_acq_glue counts them
PNR_ACQ_GROUPS := $(shell awk 'BEGIN { for (p = $(PNR_POINTS); p > 1; p /= 2) n++; print 7 + 2 * (int(n / 2) + 2) + 3 }')

# Units of logic alone, with no clock port
PNR_UNCLOCKED := kg_load_select

# Units whose equivalence needs the larger memory budget. The inverse
# transform was proved with a peak of 7.9 GB.
PNR_EQ_LARGE := kg_acq_fft_forward kg_acq_fft_inverse

PNR_UNITS := \
	kg_ingest:rtl/ingest/ingest.f:-:core_rst_n,adc_rst_n \
	kg_dfe:rtl/dfe/dfe.f:-:rst_n \
	kg_mitig:rtl/mitig/mitig.f:-:rst_n \
	kg_ring:rtl/ring/ring.f:NUM_ENGINES=$(PNR_ENGINES):rst_n \
	kg_regs:rtl/regs/regs.f:NUM_CHANNELS=$(PNR_CHANNELS),NUM_ENGINES=$(PNR_ENGINES),NUM_LANES=$(PNR_LANES),FFT_MAX_POINTS=$(PNR_POINTS):rst_n \
	kg_dma:rtl/dma/dma.f:-:rst_n \
	kg_cmdq:rtl/cmdq/cmdq.f:NUM_CHANNELS=$(PNR_CHANNELS):rst_n \
	kg_sched:rtl/sched/sched.f:NUM_CHANNELS=$(PNR_CHANNELS),NUM_ENGINES=$(PNR_ENGINES):rst_n \
	kg_loop:rtl/loop/loop.f:NUM_CHANNELS=$(PNR_CHANNELS):rst_n \
	kg_codemem:rtl/codemem/codemem.f:NUM_CLIENTS=$(PNR_CLIENTS):rst_n \
	kg_corr:rtl/replica/replica.f,rtl/corr/corr.f:NUM_LANES=$(PNR_LANES),ENGINE_INDEX=0:rst_n \
	kg_acq_glue:$(PNR_ACQ_LISTS):FFT_MAX_POINTS=$(PNR_POINTS):rst_n \
	kg_clear_tree:-:COPIES=$(PNR_ACQ_GROUPS):- \
	kg_acq_control_path:$(PNR_ACQ_LISTS):FFT_MAX_POINTS=$(PNR_POINTS):rst_n,port_rst_n \
	kg_acq_cache:$(PNR_ACQ_LISTS):FFT_MAX_POINTS=$(PNR_POINTS):rst_n \
	kg_acq_doppler:$(PNR_ACQ_LISTS):-:rst_n \
	kg_acq_replica:$(PNR_ACQ_LISTS):-:rst_n \
	kg_acq_fft_forward:$(PNR_ACQ_LISTS):FFT_MAX_POINTS=$(PNR_POINTS):group_rst_n \
	kg_acq_spectrum:$(PNR_ACQ_LISTS):FFT_MAX_POINTS=$(PNR_POINTS):rst_n \
	kg_acq_spectrum_build:$(PNR_ACQ_LISTS):FFT_MAX_POINTS=$(PNR_POINTS):rst_n \
	kg_acq_fft_inverse:$(PNR_ACQ_LISTS):FFT_MAX_POINTS=$(PNR_POINTS):group_rst_n \
	kg_acq_power:$(PNR_ACQ_LISTS):-:rst_n \
	kg_acq_accum:$(PNR_ACQ_LISTS):FFT_MAX_POINTS=$(PNR_POINTS):rst_n \
	kg_acq_peak:$(PNR_ACQ_LISTS):-:rst_n \
	kg_time:rtl/time/time.f:NUM_CHANNELS=$(PNR_CHANNELS):core_rst_n,adc_rst_n \
	kg_load_select:rtl/top/kg_load_select.sv:-:-

pnr_entry   = $(filter $(1):%,$(PNR_UNITS))
pnr_field   = $(subst $(comma),$(space),$(word $(2),$(subst :, ,$(call pnr_entry,$(1)))))
pnr_params  = $(filter-out -,$(call pnr_field,$(1),3))
pnr_resets  = $(filter-out -,$(call pnr_field,$(1),4))
pnr_lists   = $(filter-out -,$(call pnr_field,$(1),2))
pnr_clocks  = $(if $(filter adc_rst_n,$(call pnr_resets,$(1))),core_clk adc_clk,$(if $(filter $(1),$(PNR_UNCLOCKED)),,clk))
PNR_MODULES := $(foreach entry,$(PNR_UNITS),$(word 1,$(subst :, ,$(entry))))

# A subset, for example make pnr PNR_ONLY='kg_dfe kg_loop'
PNR_ONLY     ?=
PNR_SELECTED  = $(or $(PNR_ONLY),$(PNR_MODULES))

PNR_UNIT     ?=
PNR_UNIT_DIR  = $(PNR_DIR)/$(PNR_UNIT)
PNR_RESULTS   = results/asap7/$(PNR_UNIT)/base
PNR_REPORTS   = $(PNR_UNIT_DIR)/reports/asap7/$(PNR_UNIT)/base
pnr_fail      = { echo "$(PNR_UNIT) FAILED, $(1)" | tee $(PNR_UNIT_DIR)/summary.txt; exit 1; }

pnr:
	@failed=""; \
	for unit in $(PNR_SELECTED); do \
		$(MAKE) --no-print-directory pnr-unit PNR_UNIT=$$unit || failed="$$failed $$unit"; \
	done; \
	echo "pnr: cells, setup and hold slack (ps) at the slow and fast corner, DRC, equivalence, time"; \
	for unit in $(PNR_SELECTED); do \
		cat $(PNR_DIR)/$$unit/summary.txt 2>/dev/null || echo "$$unit FAILED, no summary"; \
	done; \
	if [ -n "$$failed" ]; then echo "pnr: FAILED:$$failed"; exit 1; fi; \
	echo "pnr: every unit routed with no DRC, setup or hold violation, and equivalent to its RTL"

pnr-unit: RESET_PORTS = $(call pnr_resets,$(PNR_UNIT))
pnr-unit: EQ_LARGE = $(filter $(PNR_UNIT),$(PNR_EQ_LARGE))
pnr-unit:
	@if [ -z "$(PNR_UNIT)" ] || [ -z "$(call pnr_entry,$(PNR_UNIT))" ]; then \
		echo "pnr-unit: PNR_UNIT must be one of $(PNR_MODULES)"; exit 1; fi
	@$(call check_lists,$(COMMON_LIST) $(call pnr_lists,$(PNR_UNIT)))
	@rm -rf $(PNR_UNIT_DIR) && mkdir -p $(PNR_UNIT_DIR)/synth
	@date +%s > $(PNR_UNIT_DIR)/start
	@for item in $(COMMON_LIST) $(call pnr_lists,$(PNR_UNIT)); do \
		case $$item in *.f) echo "-f $$item" ;; *) echo "$$item" ;; esac; \
	done > $(PNR_UNIT_DIR)/synth/unit.f
	@echo "$(PNR_UNIT): synthesis with $(or $(call pnr_params,$(PNR_UNIT)),default parameters)"
	@$(call SYNTH_CMD,$(PNR_UNIT),$(PNR_UNIT_DIR)/synth/unit.f,$(call pnr_params,$(PNR_UNIT)),$(PNR_UNIT_DIR)/synth,$(UNIT_SDC)) \
		|| $(call pnr_fail,synthesis stopped)
	@if $(call SYNTH_SDC_REFUSED,$(PNR_UNIT_DIR)/synth); then $(call pnr_fail,constraint lines not applied); fi
	@echo "$(PNR_UNIT): layout"
	@DESIGN_NAME=$(PNR_UNIT) $(call PNR,$(LAYOUT_CONFIG),$(PNR_UNIT_DIR),$(PNR_UNIT_DIR)/synth/$(PNR_UNIT).v) \
		> $(PNR_UNIT_DIR)/layout.log 2>&1 || { tail -20 $(PNR_UNIT_DIR)/layout.log; $(call pnr_fail,layout stopped); }
	@echo "$(PNR_UNIT): equivalence of the routed netlist and the RTL"
	@$(call EQ_JOB,$(PNR_UNIT_DIR)/equivalence.yaml,$(PNR_UNIT),synth/reference.v,$(PNR_RESULTS)/6_final.v,synth/stages,$(call pnr_clocks,$(PNR_UNIT)))
	@status=0; ($(call EQ_CMD,$(PNR_UNIT_DIR),equivalence.yaml)) > $(PNR_UNIT_DIR)/equivalence.log 2>&1 || status=$$?; \
	echo $$status > $(PNR_UNIT_DIR)/equivalence.status
	@slack() { awk -v corner=$$1 -v check=$$2 '$$1 == corner && $$2 == check { print $$3 }' \
		$(PNR_REPORTS)/6_corner_slack.rpt 2>/dev/null; }; \
	cells=$$($(call SYNTH_CELLS,$(PNR_UNIT_DIR)/synth)); \
	setup_slow=$$(slack WC setup); setup_fast=$$(slack BC setup); \
	hold_slow=$$(slack WC hold); hold_fast=$$(slack BC hold); \
	drc=$$(sed -n 's/.*"detailedroute__route__drc_errors\(_not_counted\)\{0,1\}": *\([0-9]*\).*/\2/p' \
		$(PNR_UNIT_DIR)/logs/asap7/$(PNR_UNIT)/base/5_2_route.json 2>/dev/null | awk '{ sum += $$1 } END { if (NR == 2) print sum }'); \
	equivalence=$$(cat $(PNR_UNIT_DIR)/equivalence.status); \
	seconds=$$(( $$(date +%s) - $$(cat $(PNR_UNIT_DIR)/start) )); \
	verdict=PASS; \
	for value in "$$cells" "$$setup_slow" "$$setup_fast" "$$hold_slow" "$$hold_fast" "$$drc"; do \
		case "$$value" in ""|-*) verdict=FAILED ;; esac; \
	done; \
	if [ "$$drc" != 0 ] || [ "$$equivalence" != 0 ]; then verdict=FAILED; fi; \
	if [ "$$equivalence" = 0 ]; then equivalence=equivalent; else equivalence="not proved (exit $$equivalence)"; fi; \
	printf '%-21s %7s cells  setup %8s %8s  hold %8s %8s  DRC %4s  %-22s %5s s  %s\n' \
		$(PNR_UNIT) "$$cells" "$${setup_slow:--}" "$${setup_fast:--}" "$${hold_slow:--}" "$${hold_fast:--}" \
		"$${drc:--}" "$$equivalence" "$$seconds" "$$verdict" | tee $(PNR_UNIT_DIR)/summary.txt; \
	[ "$$verdict" = PASS ]

# ----------------------------------------------------------------------------
# Gate-level runs
# ----------------------------------------------------------------------------

# The layout build is synthesized, and the simulator then runs one top-level
# test and a reset from unknown values on the netlist. gates-sim reruns the
# simulations on the netlist of the last make gates, including a reset with
# three command pushes after it.
GATES_BUILD      := layout
GATES_DIR        := $(BUILD)/gates
GATES_LIST       := dv/top/tb_gates.f
GATES_RESET_LIST := dv/top/tb_gates_reset.f
GATES_TEST       := top_register_map
GATES_SEED       := 1
GATES_TIMEOUT    := 3600
GATES_NETLIST     = $(GATES_DIR)/$(TOP)_netlist.v
GATES_PARAMS      = $(call build_params,$(GATES_BUILD))
GATES_SIM         = timeout $(GATES_TIMEOUT) $(SIM) $(SIM_FLAGS) $(SIM_GATE_FLAGS) \
	$(SIM_FILELIST) $(1) $(SIM_CELL_MODELS) $(GATES_NETLIST) \
	$(addprefix $(SIM_PARAM),$(GATES_PARAMS)) $(addprefix $(SIM_DEFINE)GATES_,$(GATES_PARAMS))

.PHONY: gates gates-sim
gates:
	@$(call check_lists,$(TOP_LIST) $(GATES_LIST) $(GATES_RESET_LIST))
	@rm -rf $(GATES_DIR) && mkdir -p $(GATES_DIR)/synth
	@echo "synthesis of $(TOP) build $(GATES_BUILD) into $(GATES_DIR)/synth"
	@start=$$SECONDS; \
	$(call SYNTH_CMD,$(TOP),$(TOP_LIST),$(GATES_PARAMS),$(GATES_DIR)/synth,$(CONSTRAINTS)) \
		|| { tail -40 $(GATES_DIR)/synth/synth.log; echo "gates: FAILED in synthesis"; exit 1; }; \
	echo "synthesis took $$((SECONDS - start)) s"
	@if $(call SYNTH_SDC_REFUSED,$(GATES_DIR)/synth); then \
		$(call SYNTH_SDC_LINES,$(GATES_DIR)/synth); echo "gates: FAILED, constraint lines not applied"; exit 1; fi
	@$(call SYNTH_SLACK,$(GATES_DIR)/synth)
	@$(MAKE) --no-print-directory gates-sim

# The netlist module is renamed, because the testbench's own kg_top in
# tb_gates_top.sv carries the parameters and stands in front of it.
gates-sim:
	@$(call check_lists,$(GATES_LIST) $(GATES_RESET_LIST))
	@for file in $(GATES_DIR)/synth/$(TOP).v $(SIM_CELL_MODELS); do \
		if [ ! -f "$$file" ]; then echo "gates: $$file is missing"; exit 1; fi; done
	@sed -E 's/^module $(TOP)([ (]|$$)/module $(TOP)_netlist\1/' $(GATES_DIR)/synth/$(TOP).v > $(GATES_NETLIST)
	@if [ "$$(grep -cE '^module $(TOP)_netlist([ (]|$$)' $(GATES_NETLIST))" != 1 ]; then \
		echo "gates: no module $(TOP) in $(GATES_DIR)/synth/$(TOP).v"; exit 1; fi
	@row=$$(awk -F'\t' '$$1 == "$(GATES_TEST)"' dv/top/tests.tsv); \
	field() { cut -f$$1 <<<"$$row"; }; \
	if [ -z "$$row" ] || [ "$$(field 2)" != dv/top/tb.f ] || [ "$$(field 3)" != tb_top ] || \
		[ "$$(field 5)" != pass ] || [ -n "$$(field 7)" ] || [[ " $$(field 6)" == *" param:"* ]]; then \
		echo "gates: $(GATES_TEST) is not a passing tb_top row without parameters or flags in dv/top/tests.tsv"; \
		exit 1; fi; \
	log=$(GATES_DIR)/$(GATES_TEST).log; \
	echo "simulator: $(GATES_TEST), seed $$(field 4), on the netlist"; \
	start=$$SECONDS; \
	$(call GATES_SIM,$(GATES_LIST)) $(SIM_TOP) tb_top $(SIM_SEED) $$(field 4) $$(field 6) > $$log 2>&1 \
		|| { tail -20 $$log; echo "gates: FAILED, $(GATES_TEST) on the netlist"; exit 1; }; \
	grep -q "^tb_top: $(GATES_TEST) PASSED" $$log \
		|| { tail -20 $$log; echo "gates: FAILED, no pass line in $$log"; exit 1; }; \
	echo "$(GATES_TEST) passed in $$((SECONDS - start)) s"
	@log=$(GATES_DIR)/reset.log; \
	echo "simulator: reset from unknown values, seed $(GATES_SEED), on the netlist"; \
	start=$$SECONDS; \
	$(call GATES_SIM,$(GATES_RESET_LIST)) $(SIM_TOP) tb_gates_reset $(SIM_SEED) $(GATES_SEED) > $$log 2>&1 \
		|| { tail -30 $$log; echo "gates: FAILED, reset from unknown values"; exit 1; }; \
	grep -q '^tb_gates_reset: PASSED' $$log \
		|| { tail -20 $$log; echo "gates: FAILED, no pass line in $$log"; exit 1; }; \
	grep '^tb_gates_reset: ' $$log; \
	echo "reset check passed in $$((SECONDS - start)) s"
	@log=$(GATES_DIR)/commands.log; \
	echo "simulator: reset from unknown values and three command pushes, on the netlist"; \
	start=$$SECONDS; \
	$(call GATES_SIM,$(GATES_RESET_LIST)) $(SIM_TOP) tb_gates_reset $(SIM_SEED) $(GATES_SEED) +commands \
		> $$log 2>&1 || { tail -30 $$log; echo "gates: FAILED, command pushes after reset"; exit 1; }; \
	grep -q '^tb_gates_reset: PASSED' $$log \
		|| { tail -20 $$log; echo "gates: FAILED, no pass line in $$log"; exit 1; }; \
	echo "command pushes passed in $$((SECONDS - start)) s"
	@echo "gates: passed"

# ============================================================================
# Mutants
# ============================================================================

mutants:
	@MUTANT_JOBS=$(NPROC) dv/mutants/run.sh

# ============================================================================
# Line and branch coverage
# ============================================================================

COVERAGE_DIR        := $(BUILD)/coverage
COVERAGE_TARGET     := 90
COVERAGE_EXCLUSIONS := dv/coverage_exclusions.txt
COVERAGE_PLAN       := doc/verification.rst
COVERAGE_TIMEOUT    := 3600
# The models are compiled at -O1, where the rows ran about seven times
# faster than at -O0. The tops in COVERAGE_UNOPTIMIZED_TOPS are compiled at
# -O0, because the file of the testbench's processes compiled for over half
# an hour at -O1 on a loaded machine.
COVERAGE_FLAGS      := --binary --timing --assert --coverage-line --coverage-user \
	-Wno-fatal -Wno-lint -Wno-style -MAKEFLAGS OPT_FAST=-O1 dv/coverage.vlt
COVERAGE_UNOPTIMIZED_TOPS  := tb_acq
COVERAGE_UNOPTIMIZED_FLAGS := -MAKEFLAGS OPT_FAST=-O0
# Bound checkers and cover points that every coverage model compiles
COVERAGE_EXTRA_LISTS := dv/checkers/checkers.f dv/cover/cover.f
# The subset that fits CI. Each parameter set is a model of its own, about
# a minute of processor time to build, so every testbench runs the parameter
# set of its first row only. The top-level testbench keeps its tasks and
# functions as functions of their own, because inlined into one process
# it becomes one function too large to compile. It runs the rows below,
# the shortest in the simulator that reach the top and the ring, because
# its model ran two to ten times slower than the simulator.
COVERAGE_ONE_BUILD   := all
# Tops that run every parameter set, because the default one cannot reach a
# cover point (BAD_CHANNEL needs fewer than 128 channels)
COVERAGE_ALL_BUILDS  := tb_cmdq
# The model's own testbench holds no RTL
COVERAGE_SKIP_TOPS   := tb_acq_model
COVERAGE_SPLIT_TOPS  := tb_top
COVERAGE_SPLIT_FLAGS := -fno-inline-funcs -Wno-IMPURE --output-split 20000 --output-split-cfuncs 2000
COVERAGE_TOP_ROWS    := ^top_(register_map|sample_stats|resets|clock_stop|interrupts|load|time_pps|time_event|acq_raw_capture|acq_errors|channel_queue_retire)$$

.PHONY: coverage
coverage:
	@COVERAGE_DIR=$(COVERAGE_DIR) COVERAGE_TARGET=$(COVERAGE_TARGET) \
	COVERAGE_EXCLUSIONS=$(COVERAGE_EXCLUSIONS) COVERAGE_PLAN=$(COVERAGE_PLAN) \
	COVERAGE_FLAGS='$(COVERAGE_FLAGS)' COVERAGE_EXTRA_LISTS='$(COVERAGE_EXTRA_LISTS)' \
	COVERAGE_ONE_BUILD='$(COVERAGE_ONE_BUILD)' COVERAGE_ALL_BUILDS='$(COVERAGE_ALL_BUILDS)' \
	COVERAGE_SKIP_TOPS='$(COVERAGE_SKIP_TOPS)' \
	COVERAGE_SPLIT_TOPS='$(COVERAGE_SPLIT_TOPS)' COVERAGE_SPLIT_FLAGS='$(COVERAGE_SPLIT_FLAGS)' \
	COVERAGE_TOP_ROWS='$(COVERAGE_TOP_ROWS)' \
	COVERAGE_UNOPTIMIZED_TOPS='$(COVERAGE_UNOPTIMIZED_TOPS)' \
	COVERAGE_UNOPTIMIZED_FLAGS='$(COVERAGE_UNOPTIMIZED_FLAGS)' \
	COVERAGE_BUILD_TIMEOUT=$(COVERAGE_TIMEOUT) \
	COVERAGE_JOBS=$(NPROC) dv/coverage.sh

# ============================================================================
# Formal proofs at small sizes
# ============================================================================

FORMAL_DIR     := $(BUILD)/formal
FORMAL_TIMEOUT := 3600
# Proof files whose tasks start first, the longest
FORMAL_FIRST   := kg_loop

.PHONY: formal
formal:
	@FORMAL_DIR=$(FORMAL_DIR) FORMAL_TIMEOUT=$(FORMAL_TIMEOUT) FORMAL_JOBS=$(NPROC) \
	FORMAL_FIRST='$(FORMAL_FIRST)' formal/run_proofs.sh

# ============================================================================
# Continuous integration
# ============================================================================

# The proofs are mostly a few long single-threaded tasks, so they run on two
# jobs beside the other targets instead of after them, and the other targets
# leave those two cores free. Every target runs to its end, and ci fails if
# any of them failed.
CI_FORMAL_JOBS := 2
CI_OTHER_JOBS  := $(shell n=$$(( $(NPROC) - $(CI_FORMAL_JOBS) )); [ $$n -lt 1 ] && n=1; echo $$n)

ci:
	@mkdir -p $(BUILD)
	@$(MAKE) --no-print-directory formal NPROC=$(CI_FORMAL_JOBS) > $(BUILD)/ci_formal.log 2>&1 & \
	formal_pid=$$!; \
	$(MAKE) --no-print-directory -k lint test elab coverage mutants NPROC=$(CI_OTHER_JOBS); rest=$$?; \
	wait $$formal_pid; proofs=$$?; \
	echo "formal (log in $(BUILD)/ci_formal.log):"; tail -n 30 $(BUILD)/ci_formal.log; \
	if [ $$rest -ne 0 ] || [ $$proofs -ne 0 ]; then echo "ci: FAILED"; exit 1; fi; \
	echo "ci: passed"

clean:
	rm -rf $(BUILD)
