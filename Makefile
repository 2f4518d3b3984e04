# Ikaite-RC build and test targets
# Set before the includes, whose rule targets expand it as they are read
BUILD    ?= build

include tools/flow.mk
include tools/synth.mk
include formal/formal.mk
include dv/coverage/coverage.mk

JOBS     ?= $(shell nproc)
ONLY     ?= .
SEEDS    ?= 10
SEED_BASE ?= 5000
MUTANT_IDS ?= .
REGRESS_BUILDS ?= .
BUILDS   := default lite
TOP_default := ikr_top
TOP_lite    := ikr_top_lite

VERILATOR_LINT := verilator --lint-only -Wall -Wno-DECLFILENAME --top-module
SLANG          := slang --quiet

.PHONY: all ci lint elab test regress mutants model tools-check-% clean

# Each stage runs as its own make, so that its wall and processor time can be printed at the end
CI_STAGES := lint elab test formal mutants coverage

all: ci
ci:
	@python3 dv/scripts/ci_stages.py --make "$(MAKE)" $(CI_STAGES)

tools-check-%:
	@for tool in $(TOOLS_$*); do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; done

# The four lint runs are independent, so JOBS of them go at once, each with its output in one piece
LINT_RUNS := $(foreach build,$(BUILDS),lint-verilator-$(build) lint-slang-$(build))
.PHONY: lint-tools $(LINT_RUNS)

lint: lint-tools
	@$(MAKE) --no-print-directory --output-sync=target -j$(JOBS) $(LINT_RUNS)

lint-tools:
	@command -v verilator > /dev/null || { echo "missing tool: verilator"; exit 1; }
	@command -v slang > /dev/null || { echo "missing tool: slang"; exit 1; }

$(filter lint-verilator-%,$(LINT_RUNS)): lint-verilator-%: lint-tools
	@echo "lint $* (Verilator)"
	@$(VERILATOR_LINT) $(TOP_$*) rtl/lint_waivers.vlt -f rtl/ikr_$*.f

$(filter lint-slang-%,$(LINT_RUNS)): lint-slang-%: lint-tools
	@echo "lint $* (slang)"
	@$(SLANG) --top $(TOP_$*) -f rtl/ikr_$*.f

elab: tools-check-elab
	@set -e; mkdir -p $(BUILD)/elab; for build in $(BUILDS); do \
	  top=$$( [ $$build = lite ] && echo ikr_top_lite || echo ikr_top ); \
	  echo "elab $$build"; \
	  $(ELAB_CHECK) --top $$top -f rtl/ikr_$$build.f > $(BUILD)/elab/$$build.log 2>&1 \
	    || { cat $(BUILD)/elab/$$build.log; exit 1; }; \
	done

test: tools-check-test
	python3 dv/scripts/run_tests.py --sim "$(SIM_RUN)" --cache-option "$(SIM_CACHE_OPTS)" \
	  --cache $(BUILD)/tests_cache --random-start "$(SIM_RANDOM_START)" --list dv/tests/list.txt \
	  --logs $(BUILD)/tests --jobs $(JOBS) --only '$(ONLY)'

# Random tests on SEEDS new seeds from SEED_BASE, outside CI
regress: tools-check-regress
	python3 dv/scripts/regress.py --sim "$(SIM_RUN)" --cache-option "$(SIM_CACHE_OPTS)" \
	  --random-start "$(SIM_RANDOM_START)" --lists dv/tests/list.txt dv/tests/regress.txt \
	  --out $(BUILD)/regress --only '$(ONLY)' --builds '$(REGRESS_BUILDS)' --seeds $(SEEDS) \
	  --seed-base $(SEED_BASE) --jobs $(JOBS)

mutants: tools-check-test
	@for tool in eqy sby slang; do command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; done
	python3 dv/scripts/mutants.py run --sim "$(SIM_RUN)" --cache-option "$(SIM_CACHE_OPTS)" \
	  --random-start "$(SIM_RANDOM_START)" --logs $(BUILD)/mutants --ids '$(MUTANT_IDS)' --jobs $(JOBS)

model:
	$(MAKE) -C model

clean:
	rm -rf $(BUILD)
