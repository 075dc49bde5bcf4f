# ============================================================================
# Makefile : mutant draw and run
# ============================================================================
MUTANTS_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))

PYTHON       ?= python3
MUTANT_JOBS  ?= $(shell nproc)
# Units whose rows run, all of them when empty
MUTANT_UNITS ?=
# Block whose rows run (decoder or sequencer), both when empty
MUTANT_BLOCK ?=
DRAW_ARGS    ?=

.PHONY: mutants mutants-draw

# Results go to build/mutants/results.txt, never into the table.
mutants:
	$(PYTHON) $(MUTANTS_DIR)/run.py --jobs $(MUTANT_JOBS) $(if $(MUTANT_UNITS),--units $(MUTANT_UNITS)) \
	  $(if $(MUTANT_BLOCK),--block $(MUTANT_BLOCK))

# A first draw writes the table, a later one (DRAW_ARGS=--add) only adds rows.
mutants-draw:
	$(PYTHON) $(MUTANTS_DIR)/draw.py $(DRAW_ARGS)
