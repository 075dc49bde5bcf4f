# ============================================================================
# Makefile : line and branch coverage of the shipped RTL
# ============================================================================
COVERAGE_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
ROOT         := $(abspath $(COVERAGE_DIR)/../..)

PYTHON              ?= python3
COVERAGE_BUILD      ?= $(ROOT)/build/coverage
COVERAGE_JOBS       ?= $(shell nproc)
COVERAGE_BLOCKS     ?= decoder,sequencer

# Builds at once (0: every build) and compile jobs of each (0: the
# testbench makefiles' own)
COVERAGE_BUILDS     ?= 0
COVERAGE_BUILD_JOBS ?= 0

COVERAGE_ARGS = --build $(COVERAGE_BUILD) --blocks $(COVERAGE_BLOCKS)

.PHONY: coverage coverage-report

# Builds, runs, merges and reports; report in build/coverage/report.txt
coverage:
	$(PYTHON) $(COVERAGE_DIR)/coverage.py $(COVERAGE_ARGS) --jobs $(COVERAGE_JOBS) \
	  --builds $(COVERAGE_BUILDS) --build-jobs $(COVERAGE_BUILD_JOBS)

# Report of the last merged data, without new runs
coverage-report:
	$(PYTHON) $(COVERAGE_DIR)/coverage.py $(COVERAGE_ARGS) --report-only
