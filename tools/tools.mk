# ----------------------------------------------------------------------------
# tools.mk : command lines of the team EDA tools
# ----------------------------------------------------------------------------

# ============================================================================
# Simulator
# ============================================================================

# Assertions are on unless --no-assert is given. The test runner fills in
# {seed}, {module} and {status}. A status file that begins with
# SIM_BUILD_ERROR marks a run that did not compile.
SIM              := poppy sim
SIM_FLAGS        :=
SIM_FILELIST     := -f
SIM_TOP          := --top
SIM_SEED         := --seed
SIM_PARAM        := -G
SIM_RANDOM_STATE := --two-state=random:{seed} --two-state-module {module}
SIM_STATUS       := --status {status} --status-ended
SIM_BUILD_ERROR  := refused

# Netlist runs read the platform's cell models without their specify blocks,
# so cells have no delay. No two-state option is given, so registers start
# at x.
SIM_DEFINE       := +define+
SIM_GATE_FLAGS   := -nospecify
SIM_CELL_DIR      = $(ASAP7_DIR)/verilog/stdcell
SIM_CELL_MODELS   = $(sort $(wildcard $(SIM_CELL_DIR)/*RVT*.v)) $(SIM_CELL_DIR)/empty.v

# ============================================================================
# Elaboration check
# ============================================================================

# $(call ELAB_CMD,top,file lists,parameters,black boxes,library folders)
ELAB_CMD = gatesyn lint --top $(1) --rules chip --no-latches \
	--blackbox kg_clock_gate $(addprefix --blackbox ,$(4)) \
	$(addprefix -G,$(3)) $(addprefix -f ,$(2)) $(addprefix -y ,$(5))

# ============================================================================
# Synthesis
# ============================================================================

FLOW_HOME     ?= $(error FLOW_HOME must name the OpenROAD flow scripts folder)
ASAP7_DIR      = $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR  = $(ASAP7_DIR)/lib/NLDM

# Slow corner (SS, 0.63 V, 100 C), RVT only, as in the layout flow
SYNTH_CELL_LIBS = \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz

# The macro libraries go last because the first library sets the time unit.
SYNTH_MACRO_LIBS = $(foreach macro,$(MACRO_MODULES),$(ASAP7_LIB_DIR)/$(macro).lib)
SYNTH_LIBS       = $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)

# Same cells barred as in the platform of the layout flow
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_EFFORT   := medium
SYNTH_THREADS  := $(shell nproc)

# Reset ports of the top, named to synthesis and to the equivalence job
RESET_PORTS    := core_rst_n adc_rst_n

# $(call SYNTH_CMD,top,file list,parameters,output folder,constraints)
SYNTH_CMD = SYNTH_TOP='$(1)' SYNTH_FILELIST='$(2)' SYNTH_PARAMS='$(3)' \
	SYNTH_OUT='$(4)' SYNTH_SDC='$(5)' SYNTH_LIBS='$(SYNTH_LIBS)' \
	SYNTH_DONT_USE='$(SYNTH_DONT_USE)' SYNTH_EFFORT='$(SYNTH_EFFORT)' \
	SYNTH_THREADS='$(SYNTH_THREADS)' SYNTH_RESETS='$(RESET_PORTS)' \
	gatesyn tools/synth.tcl > $(4)/synth.log 2>&1

# Worst slack of a synthesis log. FLOW-040 gives the slack estimated after
# layout buffering, the other line that of the netlist as written.
SYNTH_SLACK = grep -E 'worst slack|FLOW-040' $(1)/synth.log

# Cell count of a synthesis log, a test for constraint lines that synthesis
# could not apply (SDC-002), and those lines
SYNTH_CELLS       = sed -n 's/.*\[FLOW-040\] \([0-9]*\) cells.*/\1/p' $(1)/synth.log
SYNTH_SDC_REFUSED = grep -q 'SDC-002' $(1)/synth.log
SYNTH_SDC_LINES   = grep 'SDC-002' $(1)/synth.log

# ============================================================================
# Place and route
# ============================================================================

PNR_EXE    = $(or $(shell command -v laypnr),$(error laypnr is not on PATH))
PNR_CORES ?= $(shell nproc)

# The virtual clock of the port delays follows the arrival of the unit's
# own clock tree at its registers. PNR_ALIGN_VIRTUAL_CLOCKS=1 in the
# environment was not taken up, so a hook sets it before the tree is built.
PNR_HOOKS = PRE_CTS_TCL=$(abspath tools/pnr_ports.tcl)

# $(call PNR,config,work folder,netlist)
PNR = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(1)) \
	WORK_HOME=$(abspath $(2)) OPENROAD_EXE=$(PNR_EXE) \
	SYNTH_NETLIST_FILES=$(abspath $(3)) NUM_CORES=$(PNR_CORES) $(PNR_HOOKS)

# ============================================================================
# Equivalence
# ============================================================================

EQ_BUDGET_S     := 1800

# A unit that sets EQ_LARGE gets the larger memory budget
EQ_BUDGET_GB     = $(if $(EQ_LARGE),10,6)
EQ_RESET_CYCLES := 4

# $(call EQ_JOB,job file,top,reference,netlist,hints,clocks)
# Paths are relative to the folder of the job file. Both resets are held low
# together at the start, because synthesis folds registers that only the
# reset makes constant. The job takes single inputs, so a reset bus of the
# reference is named bit by bit. A unit with no clock and no reset gets
# neither key, since an empty reset map is refused. The reference findings
# name x values (reads past the end of an array, x constants), so an x of
# the reference is a don't-care.
EQ_JOB = { \
	echo "input_paths:"; \
	echo "  - ['$(3)', '$(3).boxes']"; \
	echo "  - ['$(4)', '$(3).boxes']"; \
	echo "verilog_design1_top: '$(2)'"; \
	echo "verilog_design2_top: '$(2)'"; \
	echo "liberty_files: [$(subst $(space),$(comma)$(space),$(foreach lib,$(SYNTH_LIBS),'$(lib)'))]"; \
	echo "mode: replace"; \
	echo "golden_x: dont_care"; \
	echo "coarse_cells: true"; \
	$(if $(6),echo "clock: [$(subst $(space),$(comma)$(space),$(foreach clock,$(6),'$(clock)'))]";) \
	$(if $(RESET_PORTS),resets=""; for port in $(RESET_PORTS); do \
		high=$$(sed -n "s/^ *input \[\([0-9]*\):0\] $$port;/\1/p" $(dir $(1))$(3) | head -1); \
		if [ -n "$$high" ]; then \
			for bit in $$(seq 0 $$high); do resets="$$resets$(comma) '$$port[$$bit]': 0"; done; \
		else resets="$$resets$(comma) '$$port': 0"; fi; \
	done; echo "reset: {$${resets#$(comma) }}";) \
	$(if $(RESET_PORTS),echo "reset_cycles: $(EQ_RESET_CYCLES)";) \
	echo "control_rule: off"; \
	echo "hints: ['$(5)']"; \
	echo "budget_wall_s: $(EQ_BUDGET_S)"; \
	echo "budget_rss_gb: $(EQ_BUDGET_GB)"; \
	echo "report_json: 'eqcheck.json'"; \
	} > $(1)

# $(call EQ_CMD,folder,job file): only exit 0 is a pass.
EQ_CMD = cd $(1) && eqcheck --config $(2)

empty :=
space := $(empty) $(empty)
comma := ,
