# =============================================================================
# mutants.mk : mutation run of the drawn RTL faults
# =============================================================================

MUTANT_TABLE ?= dv/mutants/mutants.tsv
MUTANT_UNITS ?= dv/mutants/units_in_ci

.PHONY: mutants
mutants:
	SIM_WRAPPER=$(SIM_WRAPPER) SIM_BIN=$(SIM_BIN) dv/mutants/run.sh --table $(MUTANT_TABLE) \
	  --units $(MUTANT_UNITS) --out $(BUILD_DIR)/mutants --jobs $(JOBS) all
