# Layout of one unit of the 4-port build (rtl/lpps_layout.f) on ASAP7

LPPS_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM         = asap7
export DESIGN_NAME     ?= lpps_isch
export DESIGN_NICKNAME  = lpps_layout
export FLOW_VARIANT     = $(DESIGN_NAME)
export WORK_HOME       ?= $(LPPS_ROOT)/build/pnr

# Sources
# The macro models stay out, because the macros come from the platform's
# Liberty and LEF views listed below.
LPPS_MACROS := $(shell sed -n 's/^\(rtl\/.*\)/\1/p' $(LPPS_ROOT)/rtl/lpps_macros.f)
LPPS_SOURCES := $(filter-out $(LPPS_MACROS) -f%,$(shell grep -v '^-f' $(LPPS_ROOT)/rtl/lpps_src.f))

# The link endpoints of the die build come from their own file list
ifneq ($(filter lpps_link_tx lpps_link_rx,$(DESIGN_NAME)),)
LPPS_SOURCES := $(filter-out $(LPPS_MACROS),$(shell grep '^rtl/' $(LPPS_ROOT)/rtl/lpps_link.f))
endif

export VERILOG_FILES        = $(addprefix $(LPPS_ROOT)/,$(LPPS_SOURCES))
export VERILOG_INCLUDE_DIRS = $(LPPS_ROOT)/rtl $(LPPS_ROOT)/rtl/lib
export VERILOG_DEFINES      = -D LPPS_LAYOUT
export SDC_FILE             = $(LPPS_ROOT)/syn/lpps.sdc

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
# The slot phase counter is too small for the power grid's straps at any
# utilization, so it gets a fixed core.
ifeq ($(DESIGN_NAME),lpps_slot_phase)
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

# Timing hooks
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
