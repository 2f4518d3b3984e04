# Proofs at small sizes, then their checkers in the unit testbenches. The top-level runs with every
# checker are those of the test list marked checkers, which make test runs.

FORMAL_BUILD ?= $(BUILD)/formal

# Proof runs, named formal-<proof>-<task> after formal/ikr_<proof>.sby and its task
FORMAL_REPLAY_RUNS := $(foreach proof,replay_transmit replay_receive replay_progress,$(foreach task,prove_selective prove_lite cover_selective,formal-$(proof)-$(task)))
FORMAL_REPLAY_RUNS += $(foreach task,bmc_selective bmc_lite cover_selective,formal-replay_timer-$(task))
FORMAL_LANE_RUNS := formal-lane_width-prove formal-lane_width-cover formal-lane_gearbox-bmc formal-lane_gearbox-cover
FORMAL_RUNS := $(FORMAL_REPLAY_RUNS) formal-credit-prove formal-credit-cover formal-credit-delivery_prove formal-credit-delivery_cover formal-tag-bmc formal-tx_order-bmc $(FORMAL_LANE_RUNS)
FORMAL_RUNS += formal-dma_merge-prove formal-dma_merge-cover

# Checker runs in the simulator: unit testbenches, and top-level tests with every bound checker
FORMAL_SIMS := formal-sim-selective formal-sim-lite
FORMAL_UNIT_SIMS := formal-unit-tag_tracker formal-unit-arbiter formal-unit-lane
FORMAL_LANE_SIMS := formal-lane-gearbox

.PHONY: formal formal-all formal-tools $(FORMAL_RUNS) $(FORMAL_SIMS) $(FORMAL_UNIT_SIMS) \
  $(FORMAL_LANE_SIMS)

# Each checker run holds one core, as in make test, picked by the shell's process id from the
# cores make may use
FORMAL_CORES = $(shell python3 -c 'import os; print(*sorted(os.sched_getaffinity(0)))')
FORMAL_SIM = set -- $(FORMAL_CORES); shift $$(( $$$$ % $$\# )); taskset --cpu-list $$1 $(SIM_RUN)

# The runs are independent and each holds one core, so JOBS of them run at once. The longest
# proofs are listed first, because the last of them to start sets the wall time.
FORMAL_LONG := formal-replay_progress-prove_selective formal-lane_gearbox-bmc formal-tag-bmc \
  formal-lane_gearbox-cover formal-credit-delivery_prove

formal:
	@$(MAKE) --no-print-directory -j$(JOBS) formal-all
	@echo "formal: all proofs, covers and checker runs passed"

formal-all: $(FORMAL_LONG) $(filter-out $(FORMAL_LONG),$(FORMAL_RUNS)) $(FORMAL_SIMS) \
  $(FORMAL_UNIT_SIMS) $(FORMAL_LANE_SIMS)

formal-tools:
	@command -v sby > /dev/null || { echo "missing tool: sby"; exit 1; }
	@command -v yosys-abc > /dev/null || { echo "missing tool: yosys-abc"; exit 1; }
	@test -n "$(SIM_RUN)" || { echo "SIM_RUN is not set"; exit 1; }
	@command -v $(firstword $(SIM_RUN)) > /dev/null || { echo "missing tool: $(firstword $(SIM_RUN))"; exit 1; }
	@command -v taskset > /dev/null || { echo "missing tool: taskset"; exit 1; }

# Each run fails on a counterexample, an unreached cover, a timeout or an error. The work
# folder is absolute because the proof scripts name their sources from the formal folder. A run
# listed in formal/known_issues.txt with the assertion it fails does not stop the target when it
# fails on exactly that assertion.
$(FORMAL_RUNS): formal-%: formal-tools
	@mkdir -p $(FORMAL_BUILD)
	@proof=$(word 1,$(subst -, ,$*)); task=$(word 2,$(subst -, ,$*)); \
	  work=$(abspath $(FORMAL_BUILD))/$*; \
	  start=$$(date +%s); \
	  ( cd formal && TMPDIR=/tmp sby -f -d $$work ikr_$$proof.sby $$task ) \
	    > $(FORMAL_BUILD)/$*.log 2>&1; status=$$?; \
	  echo "$* $$(grep -E 'DONE \(' $(FORMAL_BUILD)/$*.log | tail -n 1 | sed 's/.*DONE/DONE/') $$(( $$(date +%s) - start )) s"; \
	  known=$$(grep -E "^formal-$* " formal/known_issues.txt | head -n 1); \
	  assertion=$$(echo "$$known" | awk '{print $$2}'); \
	  if [ $$status -ne 0 ]; then \
	    grep -E "failed|Unreached|ERROR|TIMEOUT" $(FORMAL_BUILD)/$*.log; \
	    if [ -n "$$known" ] && grep -qE "failed assertion .*\.$$assertion " $(FORMAL_BUILD)/$*.log; then \
	      echo "KNOWN $$known"; else exit 1; fi; \
	  elif [ -n "$$known" ]; then echo "$* passes, but is listed in formal/known_issues.txt"; fi

$(FORMAL_SIMS): formal-sim-%: formal-tools
	@mkdir -p $(FORMAL_BUILD)
	@lite=$$( [ $* = lite ] && echo 1 || echo 0 ); \
	  $(FORMAL_SIM) -f dv/unit/replay/files.f -f formal/ikr_replay_checkers.f --top ikr_replay_tb \
	    --seed 1 -GLite=$$lite > $(FORMAL_BUILD)/sim-$*.log 2>&1; status=$$?; \
	  echo "formal-sim-$* $$(tail -n 1 $(FORMAL_BUILD)/sim-$*.log)"; \
	  if [ $$status -ne 0 ]; then grep -iE "error|fail" $(FORMAL_BUILD)/sim-$*.log | head -20; exit 1; fi

# The tag, ordering and width decision checkers in their unit testbenches
formal-unit-tag_tracker: checkers := formal/ikr_tag_checkers.f
formal-unit-arbiter: checkers := formal/ikr_tx_order_checkers.f
formal-unit-lane: checkers := formal/ikr_lane_width_checkers.f
$(FORMAL_UNIT_SIMS): formal-unit-%: formal-tools
	@mkdir -p $(FORMAL_BUILD)
	@$(FORMAL_SIM) -f dv/unit/$*/files.f -f $(checkers) --top ikr_$*_tb --seed 1 \
	    > $(FORMAL_BUILD)/unit-$*.log 2>&1; status=$$?; \
	  echo "formal-unit-$* $$(tail -n 1 $(FORMAL_BUILD)/unit-$*.log)"; \
	  if [ $$status -ne 0 ]; then grep -iE "error|fail" $(FORMAL_BUILD)/unit-$*.log | head -20; exit 1; fi

# The gearbox harness under random flits, lane tests, width changes and resets
$(FORMAL_LANE_SIMS): formal-lane-%: formal-tools
	@mkdir -p $(FORMAL_BUILD)
	@$(FORMAL_SIM) -f formal/ikr_lane_$*_checkers.f --top ikr_lane_$*_sim --seed 1 \
	    > $(FORMAL_BUILD)/lane-$*.log 2>&1; status=$$?; \
	  echo "formal-lane-$* $$(grep -E '^$*:' $(FORMAL_BUILD)/lane-$*.log | tail -n 1)"; \
	  if [ $$status -ne 0 ] || ! grep -qE '^$*: ' $(FORMAL_BUILD)/lane-$*.log; then \
	    grep -iE "error|fail" $(FORMAL_BUILD)/lane-$*.log | head -20; exit 1; fi
