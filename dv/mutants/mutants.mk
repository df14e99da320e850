# =============================================================================
# mutants.mk : mutation run of the drawn RTL faults
# =============================================================================

MUTANT_TABLE ?= dv/mutants/mutants.tsv
MUTANT_UNITS ?= dv/mutants/units_in_ci

# Every mutant is a new build, so the simulator's build cache is left out
.PHONY: mutants
mutants:
	$(SIM_ENV) SIM_CACHE= dv/mutants/run.sh --table $(MUTANT_TABLE) \
	  --units $(MUTANT_UNITS) --out $(BUILD_DIR)/mutants --jobs $(JOBS) all
