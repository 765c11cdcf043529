# Full-length performance runs of the top-level testbench, side by side

PERF_DIR    := build/perf
PERF_RUNS   ?= perf:uniform:0.95 perf:bursty:0.95 perf:unbalanced:0.90 perf:diagonal:0.90 \
               perf:logdiag:0.90 drain_return:uniform:0.70 drain_return:bursty:0.70
PERF_CYCLES ?= 200000

.PHONY: perf

perf:
	@mkdir -p $(PERF_DIR)
	@for run in $(PERF_RUNS); do \
	  test=$${run%%:*}; rest=$${run#*:}; model=$${rest%%:*}; load=$${rest##*:}; \
	  $(SIM_RUN) $(PERF_DIR)/$${test}_$${model}_$${load}.log lpps_tb 1 \
	    rtl/lpps.f,dv/sva/lpps_sva.f,dv/top/tb.f \
	    +TEST=$$test +MODEL=$$model +LOAD=$$load +W=0.5 +CYCLES=$(PERF_CYCLES) & \
	done; wait
	@status=0; \
	for run in $(PERF_RUNS); do \
	  test=$${run%%:*}; rest=$${run#*:}; model=$${rest%%:*}; load=$${rest##*:}; \
	  name=$${test}_$${model}_$${load}; log=$(PERF_DIR)/$$name.log; \
	  if grep -q "TEST PASSED" $$log && ! grep -q "TEST FAILED" $$log; then \
	    echo "PASS  $$name"; \
	  else \
	    echo "FAIL  $$name (log: $$log)"; status=1; \
	  fi; \
	  grep "^figure:" $$log | sed 's/^/      /'; \
	done; \
	exit $$status
