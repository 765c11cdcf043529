# Full-length performance runs of the top-level testbench, side by side

PERF_DIR    := build/perf
PERF_RUNS   ?= uniform:0.95 bursty:0.95 unbalanced:0.90 diagonal:0.90 logdiag:0.90
PERF_CYCLES ?= 200000

.PHONY: perf

perf:
	@mkdir -p $(PERF_DIR)
	@for run in $(PERF_RUNS); do \
	  model=$${run%%:*}; load=$${run##*:}; \
	  $(SIM_RUN) $(PERF_DIR)/perf_$$model.log lpps_tb 1 rtl/lpps.f,dv/sva/lpps_sva.f,dv/top/tb.f \
	    +TEST=perf +MODEL=$$model +LOAD=$$load +W=0.5 +CYCLES=$(PERF_CYCLES) & \
	done; wait
	@status=0; \
	for run in $(PERF_RUNS); do \
	  model=$${run%%:*}; log=$(PERF_DIR)/perf_$$model.log; \
	  if grep -q "TEST PASSED" $$log && ! grep -q "TEST FAILED" $$log; then \
	    echo "PASS  perf_$$model"; \
	  else \
	    echo "FAIL  perf_$$model (log: $$log)"; status=1; \
	  fi; \
	  grep "^figure:" $$log | sed 's/^/      /'; \
	done; \
	exit $$status
