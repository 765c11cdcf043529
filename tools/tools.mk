# Tool commands of the team flow, included by the top Makefile

SIM_RUN    := tools/sim_test.sh
ELAB_RUN    = gatesyn lint --top $(or $(2),lpps_top) --rules chip --no-latches $(foreach macro,$(basename $(notdir $(file <rtl/lpps_macros.f))),--blackbox $(macro)) -f $(1)
SYNTH_RUN  := tools/synth.sh

# The whole full build maps each repeated unit once, the planes included
ifeq ($(UNITS),)
synth: export SYNTH_APART ?= lpps_ing lpps_ibuf lpps_disp lpps_isch lpps_plane lpps_ecred lpps_reasm lpps_reseq
endif

# A die top maps the units it repeats once, the link endpoints included
SYNTH_DIE_APART_lpps_plane_die := lpps_plane lpps_link_tx lpps_link_rx
SYNTH_DIE_APART_lpps_port_die  := lpps_ing lpps_ibuf lpps_disp lpps_isch lpps_ecred lpps_reasm lpps_reseq lpps_link_tx lpps_link_rx
SYNTH_DIE_RUN = SYNTH_APART="$(or $(SYNTH_APART),$(SYNTH_DIE_APART_$(2)))" $(SYNTH_RUN) $(1) $(2)

NETLIST_TEST_RUN := tools/netlist_test.sh

TOOLS_USED := poppy gatesyn laypnr eqcheck

tools-check:
	@for t in $(TOOLS_USED); do command -v $$t >/dev/null || { echo "missing tool: $$t"; exit 1; }; done

# Layout: gatesyn and laypnr inside the stock OpenROAD flow, then eqcheck
LAYOUT_MAKE = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/flow/config.mk NUM_CORES=$(NUM_CORES)

export PNR_SYNTH = $(LAYOUT_MAKE) PNR_TOOL=laypnr YOSYS_EXE=$(shell command -v gatesyn) \
  SYNTH_GATESYN_TCL=$(CURDIR)/tools/layout_synth.tcl \
  'SYNTH_GATESYN_STAGES=$$(WORK_HOME)/$$(LAYOUT_UNIT)/stages' \
  'RUN_YOSYS_ARGS=--orfs -o $$(WORK_HOME)/$$(LAYOUT_UNIT)/netlist.v' run-yosys
export PNR_FLOW  = $(LAYOUT_MAKE) OPENROAD_EXE=$(shell command -v laypnr) POST_FLOORPLAN_TCL=$(CURDIR)/tools/layout_clocks.tcl
export PNR_EQUIV = tools/equiv.sh
