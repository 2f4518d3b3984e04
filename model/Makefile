# Replay and lane test models, checked with rumur

MODELS := replay_message replay_pipeline replay_transmit lane_test
BUILD ?= $(CURDIR)/../build/model
RUMUR ?= rumur
CC ?= cc
CFLAGS := -O2 -mcx16
LDLIBS := -lpthread
TIME_LIMIT ?= 300
THREADS ?= 1

.PHONY: all model clean
.SECONDARY:
all model: $(MODELS:%=$(BUILD)/%.log)

$(BUILD):
	mkdir -p $@

# Both sides in L0 with nothing left to do is where a lane test run ends, so
# only a state without any enabled rule counts as a deadlock there.
$(BUILD)/lane_test.c: RUMUR_OPTIONS := --deadlock-detection stuck

$(BUILD)/%.c: %.m | $(BUILD)
	$(RUMUR) $(RUMUR_OPTIONS) --threads $(THREADS) --output $@ $<

$(BUILD)/%: $(BUILD)/%.c
	$(CC) $(CFLAGS) -o $@ $< $(LDLIBS)

# A model fails on any error, on a run past the time limit and when it
# does not print its clean summary.
$(BUILD)/%.log: $(BUILD)/%
	@rm -f $@
	@start=$$(date +%s); \
	timeout $(TIME_LIMIT) $< > $@.tmp 2>&1; status=$$?; \
	end=$$(date +%s); \
	grep -E "states, .* rules fired|cover .* hit" $@.tmp; \
	echo "$*: exit $$status after $$((end - start)) s"; \
	if [ $$status -ne 0 ] || ! grep -q "No error found" $@.tmp; then \
	  grep -E -A3 "error trace for|liveness property .* violated" $@.tmp; \
	  echo "$*: FAILED, trace in $@.tmp"; exit 1; \
	fi; \
	mv $@.tmp $@

clean:
	rm -rf $(BUILD)
