# ============================================================================
# Makefile : line and branch coverage of the shipped RTL
# ============================================================================
COVERAGE_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
ROOT         := $(abspath $(COVERAGE_DIR)/../..)

PYTHON         ?= python3
COVERAGE_BUILD ?= $(ROOT)/build/coverage
COVERAGE_JOBS  ?= $(shell nproc)

.PHONY: coverage coverage-report

# Builds, runs, merges and reports; report in build/coverage/report.txt
coverage:
	$(PYTHON) $(COVERAGE_DIR)/coverage.py --build $(COVERAGE_BUILD) --jobs $(COVERAGE_JOBS)

# Report of the last merged data, without new runs
coverage-report:
	$(PYTHON) $(COVERAGE_DIR)/coverage.py --build $(COVERAGE_BUILD) --report-only
