# ============================================================================
# tools.mk : team tool commands and their options
# ============================================================================
# Only this folder names the team tools. The rest of the build reaches
# them through these variables.

TOOLS_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))

# ----------------------------------------------------------------------------
# Commands
# ----------------------------------------------------------------------------
SYNTH        ?= gatesyn
SIM          ?= poppy
PNR          ?= laypnr
EQUIV        ?= eqcheck

# ----------------------------------------------------------------------------
# Simulator
# ----------------------------------------------------------------------------
# The Verilator-compatible build takes Verilator's own options and C++
# harnesses. Its build folder holds files of the simulator's own, so it
# stays under build/.
SIM_VERILATE ?= $(SIM) verilate
SIM_RUN      ?= $(SIM) sim

# ----------------------------------------------------------------------------
# Synthesis lint (make elab)
# ----------------------------------------------------------------------------
# Refuses latches, combinational loops, undriven and multiply driven nets.
SYNTH_LINT   ?= $(SYNTH) lint --rules chip --no-latches --clock clk --reset rst_n

# Macro models are read as trusted files and kept as black boxes.
SYNTH_LINT_MODEL    ?= --ours
SYNTH_LINT_BLACKBOX ?= --blackbox

# ----------------------------------------------------------------------------
# Synthesis (make synth)
# ----------------------------------------------------------------------------
SYNTH_SCRIPT  ?= $(TOOLS_DIR)/synth.tcl
SYNTH_THREADS ?= 8
SYNTH_REPORT  ?= $(TOOLS_DIR)/synth_report.py
SYNTH_VERSION ?= $(SYNTH) --version

# The run record makes the exit code tell a refused input from a design
# fault.
SYNTH_RUN     ?= $(SYNTH) --run-record

# ----------------------------------------------------------------------------
# Router and equivalence checker
# ----------------------------------------------------------------------------
PNR_EXE      ?= $(shell command -v $(PNR) 2>/dev/null)
EQUIV_RUN    ?= $(EQUIV) --config

# Unit equivalence (make equiv): synthesis, reference and check of one
# module, run by a script that takes the commands from the environment.
EQUIV_SCRIPT ?= $(TOOLS_DIR)/equiv.sh
EQUIV_ENV    ?= SYNTH=$(SYNTH) EQUIV=$(EQUIV)

# Mutant rows proved equivalent (dv/mutants/Makefile, targets equiv-ID):
# the unit synthesized from the original and from the mutant copy, and
# both netlists checked against each other and against the original RTL.
MUTANT_EQUIV_SCRIPT ?= $(TOOLS_DIR)/mutant_equiv.sh

# ----------------------------------------------------------------------------
# Tool presence
# ----------------------------------------------------------------------------
TEAM_TOOLS   := $(SYNTH) $(SIM) $(PNR) $(EQUIV)
