# Layout of one unit of the 4-port build or of the port die at that size, on ASAP7

LPPS_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

include $(LPPS_ROOT)/flow/units.mk

export LAYOUT_UNIT     ?= lpps_isch
export PLATFORM         = asap7
export DESIGN_NAME      = $(or $(UNIT_TOP_$(LAYOUT_UNIT)),$(LAYOUT_UNIT))
export DESIGN_NICKNAME  = lpps_layout
export FLOW_VARIANT     = $(LAYOUT_UNIT)
export WORK_HOME       ?= $(LPPS_ROOT)/build/pnr

# Sources
# The macro models stay out, because the macros come from the platform's
# Liberty and LEF views listed below.
LPPS_MACROS := $(shell sed -n 's/^\(rtl\/.*\)/\1/p' $(LPPS_ROOT)/rtl/lpps_macros.f)
LPPS_SOURCES := $(filter-out $(LPPS_MACROS) -f%,$(shell cat $(LPPS_ROOT)/rtl/lpps_src.f $(LPPS_ROOT)/rtl/lpps_die.f | grep -v '^-f'))
LPPS_DEFINES := LPPS_LAYOUT

# The link endpoints of the die build come from their own file list
ifneq ($(filter lpps_link_tx lpps_link_rx,$(DESIGN_NAME)),)
LPPS_SOURCES := $(filter-out $(LPPS_MACROS),$(shell grep '^rtl/' $(LPPS_ROOT)/rtl/lpps_link.f))
endif

# A unit with a file list of its own takes its sources and defines from it
ifneq ($(UNIT_LIST_$(LAYOUT_UNIT)),)
LPPS_LIST    := $(shell cd $(LPPS_ROOT) && python3 flow/filelist.py $(UNIT_LIST_$(LAYOUT_UNIT)))
LPPS_SOURCES := $(filter-out $(LPPS_MACROS) +define+%,$(LPPS_LIST))
LPPS_DEFINES := $(patsubst +define+%,%,$(filter +define+%,$(LPPS_LIST)))
endif

export VERILOG_FILES        = $(addprefix $(LPPS_ROOT)/,$(LPPS_SOURCES))
export VERILOG_INCLUDE_DIRS = $(LPPS_ROOT)/rtl $(LPPS_ROOT)/rtl/lib
export VERILOG_DEFINES      = $(addprefix -D ,$(LPPS_DEFINES))
export SDC_FILE             = $(LPPS_ROOT)/syn/lpps.sdc

ifneq ($(UNIT_PARAMS_$(LAYOUT_UNIT)),)
export VERILOG_TOP_PARAMS = $(UNIT_PARAMS_$(LAYOUT_UNIT))
endif

# Macros
LPPS_MACRO_NAMES := $(basename $(notdir $(LPPS_MACROS)))

export ADDITIONAL_LEFS  = $(foreach macro,$(LPPS_MACRO_NAMES),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(LPPS_MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# Corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
# The slot phase counter and the lane group are too small for the power
# grid's straps at any utilization, so they get a fixed core.
ifneq ($(filter lpps_slot_phase lpps_lane_group,$(LAYOUT_UNIT)),)
export DIE_AREA  = 0 0 20 20
export CORE_AREA = 2 2 18 18
else
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
endif
export PLACE_DENSITY ?= 0.60

# Timing repair
# Hold is repaired on placement estimates, and routed wires took up to a
# picosecond of it at BC, so repairs aim 20 ps past zero.
export HOLD_SLACK_MARGIN ?= 20

# Clock tree
# On the input buffer clusters of 16 sinks within 25 um with buffers every
# 60 um gave a tree of 334 to 354 ps at WC, and clusters of 64 within 100 um
# with buffers every 120 um one of 329 to 347 ps, both deeper than the tree
# that the router builds by default, so CTS_CLUSTER_SIZE,
# CTS_CLUSTER_DIAMETER and CTS_BUF_DISTANCE are left unset.

# Timing hooks
# Each corner is timed in a mode of its own (flow/modes.tcl). The flow
# sources LAYER_PARASITICS_FILE in every step right after it reads the
# constraints, so the modes are set up there, and the script then sources
# the platform's own wire values.
export LAYER_PARASITICS_FILE = $(LPPS_ROOT)/flow/modes.tcl
# The reset input is unbuffered until placement, so only data inputs are
# timed up to there (flow/unplaced.tcl and flow/placed.tcl).
export PRE_FLOORPLAN_TCL     = $(LPPS_ROOT)/flow/unplaced.tcl
export PRE_CTS_TCL           = $(LPPS_ROOT)/flow/placed.tcl
export POST_CTS_TCL          = $(LPPS_ROOT)/flow/cts.tcl
export POST_FINAL_REPORT_TCL = $(LPPS_ROOT)/flow/report.tcl

# Routing
# M5 keep-out over the pin edge of each 128x64 register file, this far to
# either side in microns (flow/regfile_pins.tcl). No layers, no keep-out.
export REGFILE_PIN_KEEPOUT        ?= 0.2
export REGFILE_PIN_KEEPOUT_LAYERS ?= M5
export PRE_GLOBAL_ROUTE_TCL        = $(LPPS_ROOT)/flow/regfile_pins.tcl
