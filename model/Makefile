# Murphi models of the egress credit protocol and the die-to-die link

RUMUR      ?= rumur
RUMURFLAGS ?= --colour off
CC         ?= cc
CFLAGS     ?= -O2 -mcx16
BUILD      ?= ../build/model
TIMEOUT    ?= 300

MODELS := ecred_msgs grant_pipe link_msgs link_msgs_resets link_msgs_drain \
          link_tx_pipe

# The link message model runs in three settings: with a frame error, with a
# die reset and with a drain. Any two together take far longer than the
# timeout.
link_msgs_resets_SET := ERRORS=0 RESETS=1
link_msgs_drain_SET := ERRORS=0 DRAIN=1 LANE0_FRAMES=2 CELLS0=2

# Runs with one rule broken on purpose, each with the property it must break
COUNTEREXAMPLES := grant_pipe_raise_in_grant link_msgs_dl1 link_msgs_dl2 \
                   link_msgs_dl3 link_msgs_dl4 link_msgs_quiet
grant_pipe_raise_in_grant_FAULT := RAISE_FAULT: 1
grant_pipe_raise_in_grant_EXPECT := claims never exceed the store
link_msgs_dl1_SET := SEEN_FAULT=1
link_msgs_dl1_EXPECT := an up lane went down on an init sent before the far end went down
link_msgs_dl2_SET := NAK_FAULT=1
link_msgs_dl2_EXPECT := one replay per error episode
link_msgs_dl3_SET := FLUSH_FAULT=1 ERRORS=0 RESETS=1
link_msgs_dl3_EXPECT := no lane up while the plane holds a cell of an earlier session
link_msgs_dl4_SET := EMPTY_FAULT=1 ERRORS=0 DRAIN=1 LANE0_FRAMES=2 CELLS0=2
link_msgs_dl4_EXPECT := drained only when every cell is through the plane
link_msgs_quiet_SET := QUIET_FAULT=1 ERRORS=0 RESETS=1
link_msgs_quiet_EXPECT := acknowledgement outside the window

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

# A link variant sets each NAME=VALUE of its list in the constants
$(BUILD)/link_msgs_%.m: link_msgs.m | $(BUILD)
	cp $< $@.tmp
	for setting in $($(notdir $(basename $@))_SET); do \
	  name=$${setting%%=*}; value=$${setting#*=}; \
	  sed -i "s/^  $$name: [0-9]*;/  $$name: $$value;/" $@.tmp; \
	  grep -q "^  $$name: $$value;" $@.tmp || exit 1; \
	done
	mv $@.tmp $@

# The link models check progress as a liveness property instead of by
# deadlock detection: a transmitter can always send a frame, and a lane
# that went down at its replay limit stops.
$(BUILD)/link_msgs_%.c: $(BUILD)/link_msgs_%.m
	$(RUMUR) $(RUMURFLAGS) --deadlock-detection off --output $@ $<

$(BUILD)/link_msgs.c $(BUILD)/link_tx_pipe.c: RUMURFLAGS += --deadlock-detection off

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
