# ============================================================================
# logicals.mk : BP+OSD logical table, regenerated and compared
# ============================================================================
# Included by the top Makefile, or run alone from the repository root with
# make -f dv/bposd/logicals.mk TARGET.

PYTHON            ?= python3
BP_LOGICALS_GEN   := rtl/gen_bp_logicals.py
BP_LOGICALS_TABLE := rtl/cq_bp_logicals.vh

.PHONY: bp-logicals lint-bp-logicals

bp-logicals:
	$(PYTHON) $(BP_LOGICALS_GEN) --output $(BP_LOGICALS_TABLE)

lint-bp-logicals:
	@$(PYTHON) $(BP_LOGICALS_GEN) --check --output $(BP_LOGICALS_TABLE)
