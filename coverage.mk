# =============================================================================
# coverage.mk : line and branch coverage of the test lists under Verilator
# =============================================================================

COVERAGE_DIR        ?= $(BUILD_DIR)/coverage
COVERAGE_LISTS      ?= dv/tests.list
COVERAGE_EXCLUSIONS ?= dv/coverage_exclusions.txt
COVERAGE_MIN        ?= 90
COVERAGE_JOBS       ?= $(JOBS)

.PHONY: coverage coverage-report
coverage:
	dv/verilator/coverage_run.sh $(COVERAGE_DIR) $(COVERAGE_JOBS) $(COVERAGE_LISTS)
	$(MAKE) --no-print-directory coverage-report

coverage-report:
	@cat $(COVERAGE_DIR)/results.txt
	python3 dv/scripts/coverage_report.py --data $(COVERAGE_DIR) \
	  --exclusions $(COVERAGE_EXCLUSIONS) --minimum $(COVERAGE_MIN) --missed 12 \
	  >$(COVERAGE_DIR)/report.txt; status=$$?; cat $(COVERAGE_DIR)/report.txt; exit $$status
