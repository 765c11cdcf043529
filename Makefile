# Lifford-PPS build and test

.DEFAULT_GOAL := all

include tools/tools.mk
include dv/top/perf.mk

BUILDS      := rtl/lpps.f rtl/lpps_layout.f rtl/lpps_nomcast.f rtl/lpps_nodrain.f rtl/lpps_noflowstats.f \
               rtl/lpps_32.f rtl/lpps_32_layout.f rtl/lpps_32_nomcast.f rtl/lpps_32_nodrain.f \
               rtl/lpps_32_noflowstats.f
# Builds of the die tops, each as file list:top
DIE_BUILDS  := rtl/lpps_plane_die.f:lpps_plane_die rtl/lpps_port_die.f:lpps_port_die rtl/lpps_port_die_layout.f:lpps_port_die \
               rtl/lpps_port_die_nodrain_layout.f:lpps_port_die
LINT_WAIVE  := rtl/lint_waivers.vlt
TESTS       ?= .
FORMAL      ?= .
COVERAGE_LIST ?= dv/coverage/tests.list

.PHONY: all lint test elab coverage formal model clean tools-check

all: lint test elab

# Each build is linted in its own job; a job's output is printed when all are done.
# The link endpoints are linted as tops of their own.
LINK_BUILD  := rtl/lpps_link.f
LINK_TOPS   := lpps_link_tx lpps_link_rx
# Two lint jobs at a time, because a full-size 16-port build takes about 3 GB in Verilator.
# A full-size 32-port build takes far more (doc/implementation.rst, Elaboration checks).
LINT_PARALLEL ?= 2
# Verilator takes more memory on a full-size 32-port build than the machine
# has (doc/implementation.rst, Elaboration checks), so make lint reads those
# builds in slang alone and make lint-32-full runs Verilator on them one at a
# time, outside CI.
BUILDS_32_FULL := rtl/lpps_32.f rtl/lpps_32_nomcast.f rtl/lpps_32_nodrain.f rtl/lpps_32_noflowstats.f
LINT_JOBS   := $(foreach f,$(filter-out $(BUILDS_32_FULL),$(BUILDS)),$(f):lpps_top) \
               $(foreach t,$(LINK_TOPS),$(LINK_BUILD):$(t)) $(DIE_BUILDS)

# Every RTL and testbench source must be as Verible formats it
FORMAT_FILES = $(wildcard rtl/*.v rtl/*.vh rtl/lib/*.v rtl/lib/macros/*.v dv/*/*.sv dv/*/*.svh dv/*/*/*.sv dv/*/*/*.svh dv/*/*/*.v)

lint:
	@command -v verible-verilog-format >/dev/null || { echo "lint: missing tool verible-verilog-format"; exit 1; }; \
	bad=0; for f in $(FORMAT_FILES); do \
	  verible-verilog-format --verify $$f >/dev/null 2>&1 || { echo "lint: $$f is not Verible-formatted"; bad=1; }; \
	done; [ $$bad -eq 0 ] || exit 1; echo "lint: $(words $(FORMAT_FILES)) files Verible-formatted"
	@mkdir -p build/lint; rm -f build/lint/*.status; \
	printf '%s\n' $(LINT_JOBS) | xargs -P $(LINT_PARALLEL) -I JOB sh -c ' \
	  f=$${1%%:*}; top=$${1##*:}; name=$$(basename $$f .f)-$$top; \
	  if ( verilator --lint-only -Wall --top-module $$top $(LINT_WAIVE) -f $$f \
	    && slang --top $$top -q -f $$f ) >build/lint/$$name.log 2>&1; \
	  then echo clean; else echo FAILED; fi >build/lint/$$name.status' sh JOB; \
	status=0; \
	for job in $(LINT_JOBS); do \
	  f=$${job%%:*}; top=$${job##*:}; name=$$(basename $$f .f)-$$top; \
	  if [ "$$(cat build/lint/$$name.status 2>/dev/null)" = clean ]; then echo "lint: $$name clean"; \
	  else echo "lint: $$name FAILED"; cat build/lint/$$name.log; status=1; fi; \
	done; \
	for f in $(BUILDS_32_FULL); do \
	  name=$$(basename $$f .f)-lpps_top; \
	  if slang --top lpps_top -q -f $$f >build/lint/$$name.log 2>&1; then echo "lint: $$name clean in slang"; \
	  else echo "lint: $$name FAILED in slang"; cat build/lint/$$name.log; status=1; fi; \
	done; \
	exit $$status

.PHONY: lint-32-full

lint-32-full:
	@mkdir -p build/lint; status=0; \
	for f in $(BUILDS_32_FULL); do \
	  name=$$(basename $$f .f)-lpps_top; \
	  if verilator --lint-only -Wall --top-module lpps_top $(LINT_WAIVE) -f $$f >build/lint/$$name-verilator.log 2>&1; \
	  then echo "lint: $$name clean in Verilator"; \
	  else echo "lint: $$name FAILED in Verilator"; tail -20 build/lint/$$name-verilator.log; status=1; fi; \
	done; \
	exit $$status

# Bound checkers with each build they bind into, slang warnings failing. A
# job is its sources, comma-separated, and its top. A .f is read as a list.
SVA_LINT_JOBS := rtl/lpps.f,dv/sva/lpps_sva.f:lpps_top \
  rtl/lpps_layout.f,dv/sva/lpps_sva.f:lpps_top \
  rtl/lpps_port_die.f,dv/sva/lpps_sva.f,dv/sva/lpps_link_chk.sv,dv/sva/lpps_port_die_sva.f:lpps_port_die \
  rtl/lpps_plane_die.f,dv/sva/lpps_link_sva.f:lpps_plane_die

lint: lint-sva

.PHONY: lint-sva

lint-sva:
	@command -v slang >/dev/null || { echo "lint: missing tool slang"; exit 1; }; \
	mkdir -p build/lint; status=0; \
	for job in $(SVA_LINT_JOBS); do \
	  srcs=$${job%%:*}; top=$${job##*:}; args=; \
	  for f in $$(echo $$srcs | tr , ' '); do \
	    case $$f in *.f) args="$$args -f $$f" ;; *) args="$$args $$f" ;; esac; \
	  done; \
	  log=build/lint/sva-$$top-$$(basename $${srcs%%,*} .f).log; \
	  if slang --top $$top -q -Werror $$args >$$log 2>&1; then echo "lint: checkers of $${srcs%%,*} $$top clean"; \
	  else echo "lint: checkers of $${srcs%%,*} $$top FAILED"; cat $$log; status=1; fi; \
	done; \
	exit $$status

# The per-landing tier of dv/tests.list; regress runs every test of the list
.PHONY: regress

test:
	@bash dv/run_tests.sh $(SIM_RUN) '$(TESTS)' landing

regress:
	@bash dv/run_tests.sh $(SIM_RUN) '$(TESTS)' all

elab:
	@set -e; for b in $(addsuffix :lpps_top,$(BUILDS)) $(DIE_BUILDS); do \
	  f=$${b%%:*}; top=$${b##*:}; \
	  echo "elab: $$f"; \
	  $(call ELAB_RUN,$$f,$$top); \
	done; \
	for top in $(LINK_TOPS); do \
	  echo "elab: $(LINK_BUILD) $$top"; \
	  $(call ELAB_RUN,$(LINK_BUILD),$$top); \
	done

# Line, branch and cover-point coverage of dv/coverage/tests.list in Verilator
coverage:
	@COVERAGE_LIST='$(COVERAGE_LIST)' bash dv/coverage/run.sh

# Proofs of dv/formal/*/*.sby; FORMAL picks tasks by name (disp, xpoint_loop)
formal:
	@bash dv/formal/run.sh '$(FORMAL)'

model:
	@$(MAKE) -C model

# Synthesis, not in CI. UNITS names modules to build alone at the build's sizes.
.PHONY: synth synth-layout synth-32 synth-link synth-die

synth:
	@$(SYNTH_RUN) rtl/lpps.f $(UNITS)

synth-layout:
	@$(SYNTH_RUN) rtl/lpps_layout.f $(UNITS)

# The 32-port family at full size, unit by unit with UNITS
synth-32:
	@$(SYNTH_RUN) rtl/lpps_32.f $(UNITS)

# The link endpoints of the die build, each alone under the unit boundary budgets
synth-link:
	@$(SYNTH_RUN) $(LINK_BUILD) $(or $(UNITS),$(LINK_TOPS))

# Both die tops at full size, each in a run of its own; DIE picks one
DIE_TOPS := lpps_plane_die lpps_port_die

synth-die:
	@$(foreach top,$(or $(DIE),$(DIE_TOPS)),$(call SYNTH_DIE_RUN,rtl/$(top).f,$(top)) &&) true

# Top-level test on the synthesized layout build from X
.PHONY: netlist-test

netlist-test:
	@$(NETLIST_TEST_RUN) $(NETLIST_ARGS)

# Layout of the 4-port build and both dies of that size, one unit at a
# time, not in CI. UNITS picks units, flow/units.mk lists the dies' own.
.PHONY: pnr

PNR_UNITS := lpps_slot_phase lpps_lane_group lpps_isch lpps_disp lpps_ing lpps_csr lpps_csr_port_die lpps_ecred lpps_link_rx lpps_link_tx lpps_reasm lpps_reseq lpps_port_die_plane lpps_plane lpps_plane_die_plane lpps_ibuf lpps_plane_csr
NUM_CORES ?= 2

pnr:
	@NUM_CORES=$(NUM_CORES) bash flow/pnr.sh $(or $(UNITS),$(PNR_UNITS))

clean:
	rm -rf build

# Mutation run over dv/mutants/mutants.tsv
.PHONY: mutants

mutants: UNITS ?= .
mutants:
	@bash dv/mutants/run.sh $(SIM_RUN) '$(UNITS)'
