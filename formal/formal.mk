# Replay proofs at 3-bit sequence numbers, then their checkers in the unit testbench

FORMAL_BUILD ?= $(BUILD)/formal
FORMAL_SIDES := transmit receive
FORMAL_TASKS := prove_selective prove_lite cover_selective
FORMAL_RUNS  := $(foreach side,$(FORMAL_SIDES),$(foreach task,$(FORMAL_TASKS),formal-$(side)-$(task)))
FORMAL_SIMS  := formal-sim-selective formal-sim-lite

.PHONY: formal formal-tools $(FORMAL_RUNS) $(FORMAL_SIMS)

formal: $(FORMAL_RUNS) $(FORMAL_SIMS)
	@echo "formal: all proofs, covers and checker runs passed"

formal-tools:
	@command -v sby > /dev/null || { echo "missing tool: sby"; exit 1; }
	@command -v yosys-abc > /dev/null || { echo "missing tool: yosys-abc"; exit 1; }
	@test -n "$(SIM_RUN)" || { echo "SIM_RUN is not set"; exit 1; }
	@command -v $(firstword $(SIM_RUN)) > /dev/null || { echo "missing tool: $(firstword $(SIM_RUN))"; exit 1; }

# Each run fails on a counterexample, an unreached cover, a timeout or an error. The work
# folder is absolute because the proof scripts name their sources from the formal folder.
$(FORMAL_RUNS): formal-%: formal-tools
	@mkdir -p $(FORMAL_BUILD)
	@side=$(word 1,$(subst -, ,$*)); task=$(word 2,$(subst -, ,$*)); \
	  work=$(abspath $(FORMAL_BUILD))/$*; \
	  start=$$(date +%s); \
	  ( cd formal && TMPDIR=/tmp sby -f -d $$work ikr_replay_$$side.sby $$task ) \
	    > $(FORMAL_BUILD)/$*.log 2>&1; status=$$?; \
	  echo "$* $$(grep -E 'DONE \(' $(FORMAL_BUILD)/$*.log | tail -n 1 | sed 's/.*DONE/DONE/') $$(( $$(date +%s) - start )) s"; \
	  if [ $$status -ne 0 ]; then grep -E "failed|Unreached|ERROR|TIMEOUT" $(FORMAL_BUILD)/$*.log; exit 1; fi

$(FORMAL_SIMS): formal-sim-%: formal-tools
	@mkdir -p $(FORMAL_BUILD)
	@lite=$$( [ $* = lite ] && echo 1 || echo 0 ); \
	  $(SIM_RUN) -f dv/unit/replay/files.f -f formal/ikr_replay_checkers.f --top ikr_replay_tb \
	    --seed 1 -GLite=$$lite > $(FORMAL_BUILD)/sim-$*.log 2>&1; status=$$?; \
	  echo "formal-sim-$* $$(tail -n 1 $(FORMAL_BUILD)/sim-$*.log)"; \
	  if [ $$status -ne 0 ]; then grep -iE "error|fail" $(FORMAL_BUILD)/sim-$*.log | head -20; exit 1; fi
