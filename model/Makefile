# Murphi models of the egress credit protocol

RUMUR      ?= rumur
RUMURFLAGS ?= --colour off
CC         ?= cc
CFLAGS     ?= -O2 -mcx16
BUILD      ?= ../build/model
TIMEOUT    ?= 300

MODELS := ecred_msgs grant_pipe

# Runs with one rule broken on purpose, each with the property it must break
COUNTEREXAMPLES := grant_pipe_raise_in_grant
grant_pipe_raise_in_grant_FAULT := RAISE_FAULT: 1
grant_pipe_raise_in_grant_EXPECT := claims never exceed the store

.PHONY: all clean
.SECONDARY:

all: $(MODELS:%=$(BUILD)/%.pass) $(COUNTEREXAMPLES:%=$(BUILD)/%.found)

$(BUILD):
	mkdir -p $@

$(BUILD)/%.c: %.m | $(BUILD)
	$(RUMUR) $(RUMURFLAGS) --output $@ $<

$(BUILD)/grant_pipe_%.m: grant_pipe.m | $(BUILD)
	sed 's/^  RAISE_FAULT: 0;/  $($(notdir $(basename $@))_FAULT);/' $< >$@
	grep -q '^  $($(notdir $(basename $@))_FAULT);' $@

$(BUILD)/grant_pipe_%.c: $(BUILD)/grant_pipe_%.m
	$(RUMUR) $(RUMURFLAGS) --output $@ $<

# Each input of the message model sends a fixed number of packets, so only
# the last state may be stuck.
$(BUILD)/ecred_msgs.c: RUMURFLAGS += --deadlock-detection stuck

$(BUILD)/%.bin: $(BUILD)/%.c
	$(CC) $(CFLAGS) -o $@ $< -lpthread

# The checker exits non-zero on an error, a deadlock or a failed liveness
# property. A run past the timeout fails too.
$(BUILD)/%.pass: $(BUILD)/%.bin
	@echo "model: $*"
	@rm -f $@
	@if timeout $(TIMEOUT) $< >$(BUILD)/$*.log 2>&1 && grep -q "No error found" $(BUILD)/$*.log; then \
	  grep -E "states, .* rules fired" $(BUILD)/$*.log | tail -n 1 | sed 's/^[[:space:]]*/model: $* /'; \
	  touch $@; \
	else \
	  sed -n '/error trace for/,$$p' $(BUILD)/$*.log | tail -n 80; \
	  echo "model: $* FAILED (log in $(BUILD)/$*.log)"; \
	  exit 1; \
	fi

# A counterexample run passes when the checker stops on its expected property
$(BUILD)/%.found: $(BUILD)/%.bin
	@echo "counterexample: $*"
	@rm -f $@
	@timeout $(TIMEOUT) $< >$(BUILD)/$*.log 2>&1; \
	if grep -q "$($*_EXPECT)" $(BUILD)/$*.log; then \
	  echo "counterexample: $* breaks \"$($*_EXPECT)\" as expected"; \
	  touch $@; \
	else \
	  tail -n 20 $(BUILD)/$*.log; \
	  echo "counterexample: $* FAILED, \"$($*_EXPECT)\" not broken (log in $(BUILD)/$*.log)"; \
	  exit 1; \
	fi

clean:
	rm -rf $(BUILD)
