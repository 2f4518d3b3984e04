# Line, branch and covergroup coverage of the listed tests under Verilator

COVERAGE_BUILD ?= $(or $(BUILD),build)/coverage
COVERAGE_JOBS  ?= $(or $(JOBS),$(shell nproc))

# Wall-clock limit of one run in seconds. A run that reaches it fails.
COVERAGE_TIMEOUT ?= 900

# 1 also runs the listed runs marked no-coverage
COVERAGE_ALL ?= 0

.PHONY: coverage

coverage:
	@command -v verilator > /dev/null || { echo "missing tool: verilator"; exit 1; }
	@command -v verilator_coverage > /dev/null || { echo "missing tool: verilator_coverage"; exit 1; }
	python3 dv/coverage/run_coverage.py --list dv/tests/list.txt --build $(COVERAGE_BUILD) \
	  --jobs $(COVERAGE_JOBS) --timeout $(COVERAGE_TIMEOUT) --only '$(or $(ONLY),.)' \
	  $(if $(filter 1,$(COVERAGE_ALL)),--all-runs)

# Chosen top-level tests on new seeds under Verilator, outside CI. The default top level is built
# once as for coverage, and the seeds are those make regress would pick.
.PHONY: verilator-seeds

verilator-seeds:
	@command -v verilator > /dev/null || { echo "missing tool: verilator"; exit 1; }
	python3 dv/coverage/run_seeds.py --build $(or $(BUILD),build)/verilator --only '$(ONLY)' \
	  --seeds $(SEEDS) --seed-base $(SEED_BASE) --jobs $(COVERAGE_JOBS)

# The no-coverage marks of the test list, chosen again from the data of make coverage COVERAGE_ALL=1
.PHONY: coverage-choose

coverage-choose:
	python3 dv/coverage/choose_runs.py --list dv/tests/list.txt --build $(COVERAGE_BUILD) --write
