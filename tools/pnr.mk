# ============================================================================
# pnr.mk : team tool commands of the layout, equivalence and gate runs
# ============================================================================
# Included by the top Makefile after tools.mk and syn/asap7.mk. The recipes
# there call these variables with $(call NAME,...).

# ----------------------------------------------------------------------------
# Unit synthesis
# ----------------------------------------------------------------------------
# Arguments: output folder, top, file list, parameters, SDC. The netlist is
# written as FOLDER/TOP.v and the inner stages, which guide the equivalence
# check, go to FOLDER/stages. Registers keep their polarity, so that the
# check can pair them.
PNR_SYNTH_THREADS ?= 2
PNR_LIBS           = $(ASAP7_WC_LIBS) $(ASAP7_MACRO_LIBS)

PNR_SYNTH = $(SYNTH) --run-record $(1)/synth.run.json \
    --top $(2) $(addprefix --lib ,$(PNR_LIBS)) \
    $(foreach pattern,$(ASAP7_DONT_USE),--dont-use '$(pattern)') \
    --sdc $(5) --reset rst_n --same-polarity --stages $(1)/stages \
    --threads $(PNR_SYNTH_THREADS) $(addprefix -G ,$(4)) \
    -o $(1)/$(2).v -f $(3)

# ----------------------------------------------------------------------------
# Router under the flow
# ----------------------------------------------------------------------------
PNR_FLOW_TOOLS = OPENROAD_EXE=$(PNR_EXE)

# ----------------------------------------------------------------------------
# Equivalence of the routed netlist
# ----------------------------------------------------------------------------
# Arguments: output folder, top, file list, parameters. The reference is
# the RTL as word-level cells, with the macros kept as boxes whose pins are
# compared.
PNR_REF = $(SYNTH) ref --top $(2) $(addprefix --lib ,$(PNR_LIBS)) \
    $(addprefix -G ,$(4)) --findings $(1)/findings.txt -o $(1)/ref.v -f $(3)

# Arguments: job file, top, findings. The job names its inputs in the
# folder in/ below its own.
PNR_EQUIV_JOB = $(PYTHON) $(TOOLS_DIR)/equiv_job.py --top $(2) --inputs in \
    --findings $(3) --out $(1) $(PNR_LIBS)

# Run in the folder of the job: the checker takes no input from its own
# folder and follows no link.
PNR_EQUIV = $(EQUIV_RUN) $(1)

# ----------------------------------------------------------------------------
# Gate-level runs of the decoder and sequencer netlists
# ----------------------------------------------------------------------------
# Cell models without delays, written from the slow corner Liberty files,
# for the builds of the C++ testbenches. Clock gates get none, and the
# netlists have none.
GATE_MODELS   = $(SYNTH) models $(addprefix --lib ,$(ASAP7_WC_LIBS)) -o $(1)

# The C++ testbenches through the simulator's Verilator-compatible front end
GATE_VERILATE = $(SIM_VERILATE)

# Four-state run from unknown values with the kit's cell models. Their
# specify blocks are dropped, so the delayed copies of the pins follow the
# pins.
GATE_SIM      = $(SIM_RUN) -nospecify --threads 2 --top $(1)
