# ----------------------------------------------------------------------------
# config.mk : layout settings for the ASAP7 flow
# ----------------------------------------------------------------------------

SYN_DIR := $(abspath $(dir $(DESIGN_CONFIG)))
RTL_DIR := $(abspath $(SYN_DIR)/../rtl)

export DESIGN_NAME     ?= kg_top
export DESIGN_NICKNAME  = $(DESIGN_NAME)
export PLATFORM         = asap7

# The layout starts from the synthesized netlist, not from the RTL.
export VERILOG_FILES ?= $(SYNTH_NETLIST_FILES)
export SDC_FILE       = $(SYN_DIR)/unit.sdc

# ============================================================================
# Corners
# ============================================================================

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ============================================================================
# RAM macros
# ============================================================================

# Every macro with a simulation model under rtl/common/macros
MACRO_NAMES := $(sort $(shell sed -n \
	's/^[[:space:]]*module[[:space:]]\+\(fake[A-Za-z0-9_]*\).*/\1/p' \
	$(RTL_DIR)/common/macros/*.sv 2>/dev/null))

export ADDITIONAL_LEFS = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# ============================================================================
# Floorplan and placement
# ============================================================================

# The core stands 10 um inside the die. Macros that the placer had put at
# the edge of a 2 um margin left too few tracks for the pins there.
export CORE_UTILIZATION  = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 10
export PLACE_DENSITY     = 0.60
export MACRO_PLACE_HALO  = 2 2

# The register block sends the settings of every unit out on 11,085 port
# bits, more than the edge of a 40% core holds at every second track. Its
# pins take every track, on a core at 20%. A core sized for the pins at
# every second track (7%) gave a clock tree so long that hold failed.
ifeq ($(DESIGN_NAME),kg_regs)
export CORE_UTILIZATION  = 20
export PLACE_PINS_ARGS   = -min_distance 1 -min_distance_in_tracks
endif

# The load select is a few gates between 207 ports, and the buffers that
# the flow puts on its ports take twice the area of its logic. Its core is
# sized at 5%.
ifeq ($(DESIGN_NAME),kg_load_select)
export CORE_UTILIZATION  = 5
endif

# The acquisition glue passes frames and records through on 3,332 port bits,
# which need a die edge of 320 um at every second track. A core at 3% gives
# 356 um.
ifeq ($(DESIGN_NAME),kg_acq_glue)
export CORE_UTILIZATION  = 3
endif

# The register-file macros take 50 ps of hold on their inputs. Hold repair
# before routing left a write address of the inverse transform 1.2 ps short
# at the fast corner after routing, and a path of the scheduler 2.2 ps, so
# these units are repaired with a margin.
ifneq ($(filter kg_acq_fft_forward kg_acq_fft_inverse kg_sched,$(DESIGN_NAME)),)
export HOLD_SLACK_MARGIN = 15
endif

# Macro pins are centred between the tracks above them after placement,
# and the layer above their pin columns is blocked after the power grid.
export POST_MACRO_PLACE_TCL = $(SYN_DIR)/macro_pins.tcl
export POST_PDN_TCL         = $(SYN_DIR)/macro_blockage.tcl

# ============================================================================
# Reports
# ============================================================================

export POST_FINAL_REPORT_TCL = $(SYN_DIR)/corner_slack.tcl
