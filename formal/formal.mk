# Proofs at small sizes, then their checkers in the unit and top-level testbenches

FORMAL_BUILD ?= $(BUILD)/formal

# Proof runs, named formal-<proof>-<task> after formal/ikr_<proof>.sby and its task
FORMAL_REPLAY_RUNS := $(foreach side,transmit receive,$(foreach task,prove_selective prove_lite cover_selective,formal-replay_$(side)-$(task)))
FORMAL_CREDIT_RUNS := formal-credit-prove formal-credit-cover
FORMAL_RUNS := $(FORMAL_REPLAY_RUNS) $(FORMAL_CREDIT_RUNS)

# Checker runs in the simulator: the replay unit testbench, and top-level tests with the port checkers
FORMAL_SIMS := formal-sim-selective formal-sim-lite
FORMAL_TOP_TESTS := dma_write:4 dma_read:17 err_malformed:41
FORMAL_TOP_SIMS := $(foreach test,$(FORMAL_TOP_TESTS),formal-top-$(test))

.PHONY: formal formal-tools $(FORMAL_RUNS) $(FORMAL_SIMS) $(FORMAL_TOP_SIMS)

formal: $(FORMAL_RUNS) $(FORMAL_SIMS) $(FORMAL_TOP_SIMS)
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
	@proof=$(word 1,$(subst -, ,$*)); task=$(word 2,$(subst -, ,$*)); \
	  work=$(abspath $(FORMAL_BUILD))/$*; \
	  start=$$(date +%s); \
	  ( cd formal && TMPDIR=/tmp sby -f -d $$work ikr_$$proof.sby $$task ) \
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

# A top-level test passes only with its own PASSED line and no failed assertion
$(FORMAL_TOP_SIMS): formal-top-%: formal-tools
	@mkdir -p $(FORMAL_BUILD)
	@test=$(word 1,$(subst :, ,$*)); seed=$(word 2,$(subst :, ,$*)); \
	  log=$(FORMAL_BUILD)/top-$$test-$$seed.log; \
	  $(SIM_RUN) -f rtl/ikr_default.f -f dv/tb/files.f -f formal/ikr_port_checkers.f --top ikr_tb \
	    --seed $$seed +test=$$test > $$log 2>&1; status=$$?; \
	  echo "formal-top-$$test-$$seed $$(grep -E '^TEST ' $$log | tail -n 1)"; \
	  if [ $$status -ne 0 ] || ! grep -qE "^TEST $$test PASSED" $$log; then \
	    grep -iE "error|fail" $$log | head -20; exit 1; fi
