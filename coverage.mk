# =============================================================================
# coverage.mk : line and branch coverage of the test lists under Verilator
# =============================================================================

COVERAGE_DIR        ?= $(BUILD_DIR)/coverage
COVERAGE_LISTS      ?= dv/tests.list
COVERAGE_EXCLUSIONS ?= dv/coverage_exclusions.txt
COVERAGE_MIN        ?= 90
COVERAGE_JOBS       ?= $(JOBS)
COVERAGE_TIMEOUT    ?= 900

# Tests left out of the run, as a regular expression over their names. The
# top-level tests of the builds "stages" and "stats" repeat those of the
# shipped builds, and the twins tests repeat top-level tests with the formal
# twins bound. Left out, they cost 4 of the 6 top-level builds and change the
# merged figures by one line. COVERAGE_SKIP= runs the whole list.
COVERAGE_SKIP       ?= ^top_(stages|stats|twins)_

# COVERAGE_REUSE=1 keeps the builds of an earlier run. COVERAGE_ONLY runs just
# the tests it matches and keeps the results of the others, to complete a run.
COVERAGE_ONLY       ?=
COVERAGE_RUN_FLAGS   = --timeout $(COVERAGE_TIMEOUT) $(if $(COVERAGE_SKIP),--skip '$(COVERAGE_SKIP)') \
                       $(if $(COVERAGE_ONLY),--only '$(COVERAGE_ONLY)') \
                       $(if $(filter 1,$(COVERAGE_REUSE)),--reuse)

.PHONY: coverage coverage-run coverage-report

# The report is written even when a test fails, and either failure fails
coverage:
	@python3 dv/verilator/coverage_run.py $(COVERAGE_RUN_FLAGS) \
	  $(COVERAGE_DIR) $(COVERAGE_JOBS) $(COVERAGE_LISTS); run=$$?; \
	  $(MAKE) --no-print-directory coverage-report; report=$$?; \
	  cat $(COVERAGE_DIR)/timing.txt; exit $$((run | report))

coverage-run:
	python3 dv/verilator/coverage_run.py $(COVERAGE_RUN_FLAGS) \
	  $(COVERAGE_DIR) $(COVERAGE_JOBS) $(COVERAGE_LISTS)

coverage-report:
	@python3 dv/scripts/coverage_report.py --data $(COVERAGE_DIR) \
	  --exclusions $(COVERAGE_EXCLUSIONS) --minimum $(COVERAGE_MIN) --missed 12 \
	  >$(COVERAGE_DIR)/report.txt; status=$$?; cat $(COVERAGE_DIR)/report.txt; exit $$status
