# =============================================================================
# config.mk : stock-flow settings for unit layouts on ASAP7
# =============================================================================

# Set on the command line: PNR_UNIT (a top-level instance without u_), PNR_P,
# PNR_NETLIST (the synthesized netlist) and PNR_CORES.
PNR_CONFIG_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
PNR_CORES      ?= 2

export PLATFORM            = asap7
export PLATFORM_DIR       ?= $(FLOW_HOME)/platforms/asap7
export DESIGN_NAME         = alm_pnr_$(PNR_UNIT)
export DESIGN_NICKNAME     = $(PNR_UNIT)_p$(PNR_P)
export NUM_CORES           = $(PNR_CORES)

export VERILOG_FILES       = $(PNR_NETLIST)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE            = $(PNR_CONFIG_DIR)/alm_pnr.sdc

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------

export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Memory macros
# -----------------------------------------------------------------------------

# Only the macros that the netlist instantiates are read
PNR_MACROS                := $(sort $(shell grep -ohE '^\s*fake(ram|regfile)[0-9a-z_]+' $(PNR_NETLIST) 2>/dev/null))
export ADDITIONAL_LEFS     = $(foreach m,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS     = $(foreach m,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
# A 2 um halo left channels between macros too narrow to reach their pins,
# and the router ended with spacing faults there.
PNR_MACRO_HALO             = 5
export MACRO_PLACE_HALO    = $(PNR_MACRO_HALO) $(PNR_MACRO_HALO)
export GDS_ALLOW_EMPTY     = fake.*

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------

# The die is sized for the pins where they need more edge than the cells need
# area. Small units with wide ports need it: the AXI sharing blocks, the
# descriptor fetch, job setup and the rate-recovery banks, which share the
# flush head of every row (3,990 port bits for both banks at P = 64).
# The deprecoder's symbol buffers stand in 15 columns of register files with
# a routing channel left of each, which take a wider core than their area.
PNR_MIN_CORE_tp_buffers    = 380

PNR_FLOORPLAN             := $(shell python3 $(PNR_CONFIG_DIR)/die_area.py --macro-halo $(PNR_MACRO_HALO) \
                               $(if $(PNR_MIN_CORE_$(PNR_UNIT)),--min-core $(PNR_MIN_CORE_$(PNR_UNIT))) $(PNR_NETLIST) \
                               $(PLATFORM_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef $(ADDITIONAL_LEFS))
export DIE_AREA            = $(wordlist 1,4,$(PNR_FLOORPLAN))
export CORE_AREA           = $(wordlist 5,8,$(PNR_FLOORPLAN))
export PLACE_DENSITY      ?= 0.55
export HOLD_SLACK_MARGIN   = 20
export SETUP_SLACK_MARGIN  = 0

# -----------------------------------------------------------------------------
# Per-build floorplans
# -----------------------------------------------------------------------------

# macros_<unit>.tcl, where it exists, places that build's macros, and
# PNR_PIN_EXCLUDE_<unit> lists the die edges (edge:begin-end or edge:*) kept
# free of port pins.
PNR_MACRO_TCL             := $(wildcard $(PNR_CONFIG_DIR)/macros_$(PNR_UNIT).tcl)
ifneq ($(PNR_MACRO_TCL),)
export MACRO_PLACEMENT_TCL = $(PNR_MACRO_TCL)
endif

# The datapath's macros stand on the left, right and bottom edges, and the
# buffers' columns fill the core from the bottom up
PNR_PIN_EXCLUDE_ldpc_dp    = left:* right:* bottom:*
PNR_PIN_EXCLUDE_tp_buffers = left:* right:* bottom:*

export PLACE_PINS_ARGS     = $(foreach edge,$(PNR_PIN_EXCLUDE_$(PNR_UNIT)),-exclude $(edge))

# Hold repair stops when its buffers reach a fifth of the cells, which most
# builds reach at the fast corner. PNR_HOLD_BUFFERS_<unit> gives a build a
# further hold repair after the clock tree, with that cap in percent.
PNR_HOLD_BUFFERS_harq_table   = 50
PNR_HOLD_BUFFERS_job_slots    = 50
PNR_HOLD_BUFFERS_ldpc_dp      = 50
PNR_HOLD_BUFFERS_out_dma      = 50
PNR_HOLD_BUFFERS_rr_row_start = 50
PNR_HOLD_BUFFERS_uci_demux    = 50

ifneq ($(PNR_HOLD_BUFFERS_$(PNR_UNIT)),)
export PNR_HOLD_BUFFERS    = $(PNR_HOLD_BUFFERS_$(PNR_UNIT))
export POST_CTS_TCL        = $(PNR_CONFIG_DIR)/hold_repair.tcl
endif

# Global routes make long nets slower than extraction does, which hides hold
# cells that the fast corner needs, so every build takes a hold repair on
# extracted parasitics after detailed routing. The routing step drops
# HOLD_SLACK_MARGIN, and the hook gets its own copy.
export PNR_ROUTE_HOLD_MARGIN = $(HOLD_SLACK_MARGIN)
export POST_DETAIL_ROUTE_TCL = $(PNR_CONFIG_DIR)/route_hold_repair.tcl

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------

export POST_FINAL_REPORT_TCL = $(PNR_CONFIG_DIR)/signoff.tcl
