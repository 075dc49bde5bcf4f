# ============================================================================
# Makefile : line and branch coverage of the shipped RTL
# ============================================================================
COVERAGE_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
ROOT         := $(abspath $(COVERAGE_DIR)/../..)

PYTHON              ?= python3
COVERAGE_BUILD      ?= $(ROOT)/build/coverage
COVERAGE_JOBS       ?= $(shell nproc)
COVERAGE_BLOCKS     ?= decoder,sequencer,bposd

# Testbenches whose coverage runs feed each block, as BLOCK:FOLDER
COVERAGE_SUITES     ?= decoder:dv,sequencer:dv/seq,sequencer:dv/system,bposd:dv/bposd

COVERAGE_ARGS = --build $(COVERAGE_BUILD) --blocks $(COVERAGE_BLOCKS) --suites $(COVERAGE_SUITES)

.PHONY: coverage coverage-reuse coverage-report

# Runs the coverage runs of make test, merges and reports; report in
# build/coverage/report.txt
coverage:
	$(PYTHON) $(COVERAGE_DIR)/coverage.py $(COVERAGE_ARGS) --jobs $(COVERAGE_JOBS)

# The same from the data of an earlier make test, as make ci does
coverage-reuse:
	$(PYTHON) $(COVERAGE_DIR)/coverage.py $(COVERAGE_ARGS) --reuse

# Report of the last merged data, without new runs
coverage-report:
	$(PYTHON) $(COVERAGE_DIR)/coverage.py $(COVERAGE_ARGS) --report-only
