# Full-length performance runs of the top-level and die-level testbenches, side by side

PERF_DIR      := build/perf
PERF_RUNS     ?= perf:uniform:0.95 perf:bursty:0.95 perf:unbalanced:0.90 perf:diagonal:0.90 \
                 perf:logdiag:0.90 drain_return:uniform:0.70 drain_return:bursty:0.70
PERF_DIE_RUNS ?= perf:uniform:0.95 perf:bursty:0.95
PERF_CYCLES   ?= 200000
PERF_SEED     ?= 1
PERF_ARGS     ?=

# Use cases 1 and 2 at 32 ports, apart from make perf because each run holds about 9 GB
PERF_32_RUNS  ?= perf:uniform:0.95 perf:bursty:0.95 perf:unbalanced:0.90 perf:diagonal:0.90 \
                 perf:logdiag:0.90
PERF_32_JOBS  ?= 2

# Use case 1 across the dies runs with every channel at the longest latency
PERF_TOP_FILES := rtl/lpps.f,dv/sva/lpps_sva.f,dv/top/tb.f
PERF_DIE_FILES := rtl/lpps.f,rtl/lpps_die.f,dv/die/sva.f,dv/die/tb.f
PERF_32_FILES  := rtl/lpps_32.f,dv/sva/lpps_sva.f,dv/top/tb.f

.PHONY: perf perf-32

perf:
	@mkdir -p $(PERF_DIR)
	@for run in $(PERF_RUNS); do \
	  test=$${run%%:*}; rest=$${run#*:}; model=$${rest%%:*}; load=$${rest##*:}; \
	  $(SIM_RUN) $(PERF_DIR)/$${test}_$${model}_$${load}.log lpps_tb $(PERF_SEED) $(PERF_TOP_FILES) \
	    +TEST=$$test +MODEL=$$model +LOAD=$$load +W=0.5 +CYCLES=$(PERF_CYCLES) $(PERF_ARGS) & \
	done; \
	for run in $(PERF_DIE_RUNS); do \
	  test=$${run%%:*}; rest=$${run#*:}; model=$${rest%%:*}; load=$${rest##*:}; \
	  $(SIM_RUN) $(PERF_DIR)/die_$${test}_$${model}_$${load}.log lpps_die_tb $(PERF_SEED) $(PERF_DIE_FILES) \
	    +TEST=$$test +MODEL=$$model +LOAD=$$load +LAT=8 +CYCLES=$(PERF_CYCLES) $(PERF_ARGS) & \
	done; wait
	@status=0; \
	for name in $(foreach run,$(PERF_RUNS),$(subst :,_,$(run))) \
	            $(foreach run,$(PERF_DIE_RUNS),die_$(subst :,_,$(run))); do \
	  log=$(PERF_DIR)/$$name.log; \
	  if grep -q "TEST PASSED" $$log && ! grep -q "TEST FAILED" $$log; then \
	    echo "PASS  $$name"; \
	  else \
	    echo "FAIL  $$name (log: $$log)"; status=1; \
	  fi; \
	  grep "^figure:" $$log | sed 's/^/      /'; \
	done; \
	exit $$status

perf-32:
	@mkdir -p $(PERF_DIR)
	@printf '%s\n' $(PERF_32_RUNS) | xargs -P $(PERF_32_JOBS) -I RUN sh -c ' \
	  run=RUN; test=$${run%%:*}; rest=$${run#*:}; model=$${rest%%:*}; load=$${rest##*:}; \
	  $(SIM_RUN) $(PERF_DIR)/$${test}_$${model}_$${load}_32.log lpps_tb 1 $(PERF_32_FILES) \
	    +TEST=$$test +MODEL=$$model +LOAD=$$load +W=0.5 +CYCLES=$(PERF_CYCLES)'
	@status=0; \
	for name in $(foreach run,$(PERF_32_RUNS),$(subst :,_,$(run))_32); do \
	  log=$(PERF_DIR)/$$name.log; \
	  if grep -q "TEST PASSED" $$log && ! grep -q "TEST FAILED" $$log; then \
	    echo "PASS  $$name"; \
	  else \
	    echo "FAIL  $$name (log: $$log)"; status=1; \
	  fi; \
	  grep "^figure:" $$log | sed 's/^/      /'; \
	done; \
	exit $$status
