# Line, branch and covergroup coverage of the listed tests under Verilator

COVERAGE_BUILD ?= $(or $(BUILD),build)/coverage
COVERAGE_JOBS  ?= $(or $(JOBS),$(shell nproc))

# Wall-clock limit of one run in seconds; the noisy traffic tests run for many minutes here
COVERAGE_TIMEOUT ?= 1800

# The target fails when any build or run fails. It prints "coverage below target" under 90% of
# RTL lines or branches and fails only below COVERAGE_MIN percent, which is 0 until the suite
# is expected to reach the target.
COVERAGE_MIN   ?= 0

.PHONY: coverage

coverage:
	@command -v verilator > /dev/null || { echo "missing tool: verilator"; exit 1; }
	@command -v verilator_coverage > /dev/null || { echo "missing tool: verilator_coverage"; exit 1; }
	python3 dv/coverage/run_coverage.py --list dv/tests/list.txt --build $(COVERAGE_BUILD) \
	  --jobs $(COVERAGE_JOBS) --timeout $(COVERAGE_TIMEOUT) --min $(COVERAGE_MIN) --only '$(or $(ONLY),.)'
