# =============================================================================
# config.mk : layout of one unit, ASAP7 flow settings
# =============================================================================

PNR_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export PLATFORM        = asap7
export DESIGN_NAME    ?= tq_tqr
export DESIGN_NICKNAME = $(DESIGN_NAME)
export SDC_FILE        = $(PNR_DIR)tq_unit.sdc

# -----------------------------------------------------------------------------
# Corners: slow (WC) and fast (BC), each with the RAM macros
# -----------------------------------------------------------------------------
RAM_MACROS = \
  fakeram7_2048x39 \
  fakeram_256x128 \
  fakeram_256x64 \
  fakeram7_256x32 \
  fakeram7_128x64

export ADDITIONAL_LEFS = $(foreach m,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export CORNER          = WC
export CORNERS         = WC BC
export WC_LIB_FILES    = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES    = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The macros are abstracts with no layout of their own
export GDS_ALLOW_EMPTY = fake.*

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------
export CORE_UTILIZATION  ?= 45
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
export PLACE_DENSITY     ?= 0.60
export MACRO_PLACE_HALO   = 2 2

# The output formatter has over 2,000 pins and few cells, so its die is sized
# for the pins
ifeq ($(DESIGN_NAME),tq_out)
export CORE_UTILIZATION   = 30
endif

# The cost unit has about 11,600 ports, more than the edge of its die holds
# with a pin on every second track, so its pins take every track
ifeq ($(DESIGN_NAME),tq_cost)
export PLACE_PINS_ARGS    = -min_distance 1 -min_distance_in_tracks
endif

# The inter unit's 9,407 pins need a die perimeter of about 903 um, which it
# does not reach at the default utilization (798 um)
ifeq ($(DESIGN_NAME),tq_inter)
export CORE_UTILIZATION   = 32
endif

# -----------------------------------------------------------------------------
# Timing repair
# -----------------------------------------------------------------------------
export HOLD_SLACK_MARGIN  ?= 5
export SETUP_SLACK_MARGIN ?= 0
export POST_CTS_TCL        = $(PNR_DIR)hold_repair.tcl

# With 5 ps of margin the cost unit missed hold at BC by 5 ps after routing,
# on a flop-to-flop path with 13 ps of clock skew, so its hold is repaired
# with 15 ps
ifeq ($(DESIGN_NAME),tq_cost)
export HOLD_SLACK_MARGIN   = 15
endif

# With 5 ps of margin the register file missed hold at BC by 4 ps after
# routing, from a working-set flop to an address pin of a table RAM macro
# with 22 ps of clock skew, so its hold is repaired with 15 ps too
ifeq ($(DESIGN_NAME),tq_regs)
export HOLD_SLACK_MARGIN   = 15
endif

# -----------------------------------------------------------------------------
# Per-corner timing and routed nets, written at the end of the flow
# -----------------------------------------------------------------------------
export POST_FINAL_REPORT_TCL = $(PNR_DIR)final_checks.tcl
