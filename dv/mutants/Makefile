# ============================================================================
# Makefile : mutant draw and run
# ============================================================================
MUTANTS_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
ROOT        := $(abspath $(MUTANTS_DIR)/../..)

include $(ROOT)/tools/tools.mk
include $(ROOT)/syn/asap7.mk

PYTHON       ?= python3
MUTANT_JOBS  ?= $(shell nproc)
# Units whose rows run, all of them when empty
MUTANT_UNITS ?=
# Block whose rows run (decoder, sequencer or bposd), all when empty
MUTANT_BLOCK ?=
DRAW_ARGS    ?=

.PHONY: mutants mutants-draw mutants-record

# Results go to build/mutants/results.txt, never into the table. The test
# that killed each row goes to build/mutants/kills.tsv, and mutants-record
# copies those into the table's kill column, which the next run tries first.
mutants:
	$(PYTHON) $(MUTANTS_DIR)/run.py --jobs $(MUTANT_JOBS) $(if $(MUTANT_UNITS),--units $(MUTANT_UNITS)) \
	  $(if $(MUTANT_BLOCK),--block $(MUTANT_BLOCK))

mutants-record:
	$(PYTHON) $(MUTANTS_DIR)/run.py --record

# A first draw writes the table, a later one (DRAW_ARGS=--add) only adds rows.
mutants-draw:
	$(PYTHON) $(MUTANTS_DIR)/draw.py $(DRAW_ARGS)

# ----------------------------------------------------------------------------
# Rows proved equivalent
# ----------------------------------------------------------------------------
# The row is applied to a copy of rtl/, and the unit is proved equal to the
# original for each parameter set (one a word, commas between values).
# run.py runs these targets for rows whose waiver column names them.
EQUIV_ROWS        := m61 m68
EQUIV_WORK        := $(ROOT)/build/mutants/equiv

EQUIV_UNIT_m61    := cq_seq_parity
EQUIV_SOURCES_m61 := rtl/cq_seq_parity.v
EQUIV_PARAMS_m61  := D=17,CHECK_TYPE=0 D=17,CHECK_TYPE=1 D=5,CHECK_TYPE=0 D=5,CHECK_TYPE=1 \
                     D=3,CHECK_TYPE=0 D=3,CHECK_TYPE=1

EQUIV_UNIT_m68    := cq_osd_elim
EQUIV_SOURCES_m68 := rtl/cq_osd_elim.v
EQUIV_PARAMS_m68  := CODE=1 CODE=0

.PHONY: $(EQUIV_ROWS:%=equiv-%)

$(EQUIV_ROWS:%=equiv-%): equiv-%:
	@for tool in $(SYNTH) $(EQUIV); do \
	  command -v $$tool >/dev/null 2>&1 || { echo "error: $$tool is not on PATH"; exit 1; }; \
	done
	@test -n "$(EQUIV_PARAMS_$*)" || { echo "error: row $* has no parameter set"; exit 1; }
	@rm -rf $(EQUIV_WORK)/$*; mkdir -p $(EQUIV_WORK)/$*
	@$(PYTHON) $(MUTANTS_DIR)/run.py --only $* --apply-to $(EQUIV_WORK)/$*/copy
	@status=0; \
	for set in $(EQUIV_PARAMS_$*); do \
	  params=$$(echo $$set | tr , ' '); \
	  name=$$(echo $$set | tr 'A-Z,' 'a-z_' | tr -d =); \
	  echo "$*: $(EQUIV_UNIT_$*) ($$params), log in $(EQUIV_WORK)/$*/$$name"; \
	  $(EQUIV_ENV) $(MUTANT_EQUIV_SCRIPT) $(EQUIV_WORK)/$*/$$name $(EQUIV_UNIT_$*) "$$params" rtl \
	    "$(ASAP7_WC_LIBS)" "$(ASAP7_DONT_USE)" $(ROOT) $(EQUIV_WORK)/$*/copy $(EQUIV_SOURCES_$*) \
	    || status=1; \
	done; \
	if [ $$status -eq 0 ]; then echo "PASS $*: proved equivalent to the original"; \
	else echo "FAIL $*: not proved equivalent"; fi; \
	exit $$status
