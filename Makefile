# Lifford-PPS build and test

.DEFAULT_GOAL := all

include tools/tools.mk
include dv/top/perf.mk

BUILDS      := rtl/lpps.f rtl/lpps_layout.f rtl/lpps_nomcast.f rtl/lpps_nodrain.f rtl/lpps_noflowstats.f
LINT_WAIVE  := rtl/lint_waivers.vlt
TESTS       ?= .

.PHONY: all lint test elab model clean tools-check

all: lint test elab

lint:
	@set -e; for f in $(BUILDS); do \
	  echo "lint: verilator $$f"; \
	  verilator --lint-only -Wall --top-module lpps_top $(LINT_WAIVE) -f $$f; \
	  echo "lint: slang $$f"; \
	  slang --top lpps_top -q -f $$f; \
	done

test:
	@bash dv/run_tests.sh $(SIM_RUN) '$(TESTS)'

elab:
	@set -e; for f in $(BUILDS); do \
	  echo "elab: $$f"; \
	  $(call ELAB_RUN,$$f); \
	done

model:
	@$(MAKE) -C model

# Synthesis, not in CI. UNITS names modules to build alone at the build's sizes.
.PHONY: synth synth-layout

synth:
	@$(SYNTH_RUN) rtl/lpps.f $(UNITS)

synth-layout:
	@$(SYNTH_RUN) rtl/lpps_layout.f $(UNITS)

clean:
	rm -rf build

# Mutation run over dv/mutants/mutants.tsv
.PHONY: mutants

mutants: UNITS ?= .
mutants:
	@bash dv/mutants/run.sh $(SIM_RUN) '$(UNITS)'
