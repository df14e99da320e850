# =============================================================================
# coverage.mk : line and branch coverage of the test lists
# =============================================================================

# Both test lists, because dv/coverage_skip.txt was chosen over the whole
# suite and keeps two tests of the release list
COVERAGE_DIR        ?= $(BUILD_DIR)/coverage
COVERAGE_LISTS      ?= dv/tests.list dv/tests_release.list
COVERAGE_EXCLUSIONS ?= dv/coverage_exclusions.txt
COVERAGE_MIN        ?= 90
COVERAGE_JOBS       ?= $(JOBS)
COVERAGE_TIMEOUT    ?= 1800

# Builds at a time, about one per two slots and two or more. The generator of a
# build runs on one thread for minutes, so a single build left the other slots
# idle until its tests were ready. A top-level build holds 2 GB while it is
# generated, so a build also waits while free memory is short.
COVERAGE_BUILDS     ?= $(shell expr \( $(COVERAGE_JOBS) + 3 \) / 2)

# Builds folded into others, as FILE_LIST:DEFINES:ARGS. A test of FILE_LIST
# whose defines hold DEFINES is built without them and run with ARGS added.
#
# Top level: every option is a generate block of its own, so the builds
# "stages" and "stats" hold no line or branch that the default and minimal
# builds lack. A stats test runs in the default build with the label image off
# in every set (+limg=0), which leaves its stimulus as it is, because every
# stats and stages test takes its label-image choice from +limg. A stages test
# then repeats the stats test of the same arguments, because the histogram only
# adds records, and runs once. The two folds save two of the four top-level
# builds.
#
# RAM macros: USK_ASAP7_MACROS only selects the macro models inside the RAM
# wrappers, which read and write as the behavioural arrays do. A macro test of
# the feature store, the histogram or the label image therefore reaches the
# same lines outside the wrappers in the build without it, and the wrappers'
# macro blocks are measured by the primitive tests, which keep their macro
# builds. These folds save three unit builds.
COVERAGE_FOLD       ?= dv/tests.f:+define+USK_LABEL_IMAGE=0:+limg=0 \
                       dv/tests.f:+define+USK_GRAY_STATS=0+USK_LABEL_IMAGE=0:+limg=0 \
                       dv/unit/feat/tb_feat.f:+define+USK_ASAP7_MACROS: \
                       dv/unit/hist/usk_histogram_tb.f:+define+USK_ASAP7_MACROS: \
                       dv/unit/limg/usk_label_image_tb.f:+define+USK_ASAP7_MACROS:

# Tests left out by name, each with its reason. make coverage-select writes
# the list from the per-test data of a run of the whole suite, and a test
# that it does not name runs under coverage. Up to COVERAGE_SPARE line and
# branch points of that run's union may go unreached, never a cover point,
# where leaving out the only tests that reach them saves COVERAGE_SPARE_RATE
# processor seconds a point. Each such point is named in the list.
COVERAGE_SKIP_FILE  ?= dv/coverage_skip.txt
COVERAGE_SPARE      ?= 12
COVERAGE_SPARE_RATE ?= 15

# Tests left out, as a regular expression over their names, with the reason
# that the report gives. The twins tests repeat top-level tests of the same
# arguments with the formal twins bound, which are not RTL. COVERAGE_SKIP=
# runs them as well.
COVERAGE_SKIP        ?= ^top_twins_
COVERAGE_SKIP_REASON ?= repeats of top-level tests of the same arguments with the formal twins bound

# Tests added after the selection whose top-level build no kept test uses:
# the minimal build and the builds of 1,024 labels. Each of those builds
# took about 14 processor-minutes, against seconds for the tests. They run
# in make test, and the next selection weighs them with the others.
COVERAGE_SKIP_LATE        ?= ^top_(spec|meet)_|^top_default_spec_exhaust$$
COVERAGE_SKIP_LATE_REASON ?= added after the selection, in a top-level build that no kept test uses

# Tests run shorter, as REGEX:ARGS with ARGS put before the list's own. The
# rate tests stream 256 to 512 rows of 8,192 pixels and the staircase tests
# chain 4,096 merges, and the full forms still run in make test or make
# test-release. The skip list leaves out every rate and staircase test, known
# failures included, so the short forms serve make coverage-survey alone. The
# nested U shapes of 140 rows missed five branches that 256 rows reach, so
# they have no short form.
COVERAGE_SHORTEN    ?= '^top_(default_)?rate_(comb|comb2|checker|chain)$$:+rate_height=140' \
                       '^top_stair_:+stair_steps=512'

# Builds compiled without optimisation, as a regular expression over their top
# module. The tests of the primitive and register builds took under a second
# each at -O1. The run-encoder build and its two tests took 73 s of processor
# time instead of 92 s without optimisation, and the record-DMA build 48 s
# instead of 63 s, so the unit builds whose tests take a second or less in the
# simulator are left unoptimised too. The labeling-core build compiled in
# 187 s instead of 250 s, but its tests ran two to four times as long, so it,
# the label-image, ingress and larger builds keep -O1.
COVERAGE_UNOPTIMISED ?= ^(usk_(secded|ram|ram_banked|fifo|lfsr|skid)_tb|tb_usk_regs|usk_(classifier|record_dma|gray_stage|histogram|morph|run_encoder)_tb)$$

# COVERAGE_REUSE=1 keeps the builds of an earlier run. COVERAGE_ONLY runs just
# the tests it matches and keeps the results of the others, to complete a run.
COVERAGE_ONLY       ?=
COVERAGE_RUN_FLAGS   = --timeout $(COVERAGE_TIMEOUT) --builds $(COVERAGE_BUILDS) $(if $(COVERAGE_SKIP),--skip '$(COVERAGE_SKIP):$(COVERAGE_SKIP_REASON)') \
                       $(if $(COVERAGE_SKIP_LATE),--skip '$(COVERAGE_SKIP_LATE):$(COVERAGE_SKIP_LATE_REASON)') \
                       $(if $(COVERAGE_SKIP_FILE),--skip-file $(COVERAGE_SKIP_FILE)) \
                       $(foreach rule,$(COVERAGE_FOLD),--fold '$(rule)') \
                       $(if $(COVERAGE_ONLY),--only '$(COVERAGE_ONLY)') \
                       $(if $(COVERAGE_UNOPTIMISED),--unoptimised '$(COVERAGE_UNOPTIMISED)') \
                       $(if $(filter 1,$(COVERAGE_REUSE)),--reuse)
COVERAGE_SHORT_FLAGS = $(foreach rule,$(COVERAGE_SHORTEN),--shorten $(rule))

.PHONY: coverage coverage-run coverage-report coverage-survey coverage-select

# The report is written even when a test fails, and either failure fails
coverage:
	@python3 dv/verilator/coverage_run.py $(COVERAGE_RUN_FLAGS) $(COVERAGE_SHORT_FLAGS) \
	  $(COVERAGE_DIR) $(COVERAGE_JOBS) $(COVERAGE_LISTS); run=$$?; \
	  $(MAKE) --no-print-directory coverage-report; report=$$?; \
	  cat $(COVERAGE_DIR)/timing.txt; exit $$((run | report))

coverage-run:
	python3 dv/verilator/coverage_run.py $(COVERAGE_RUN_FLAGS) $(COVERAGE_SHORT_FLAGS) \
	  $(COVERAGE_DIR) $(COVERAGE_JOBS) $(COVERAGE_LISTS)

coverage-report:
	@python3 dv/scripts/coverage_report.py --data $(COVERAGE_DIR) \
	  --exclusions $(COVERAGE_EXCLUSIONS) --minimum $(COVERAGE_MIN) --missed 12 \
	  >$(COVERAGE_DIR)/report.txt; status=$$?; cat $(COVERAGE_DIR)/report.txt; exit $$status

# =============================================================================
# Survey
# =============================================================================
# Every test in full with each short form beside it, then the choice of the
# tests that reach the same union and the new skip list. Run after tests or
# RTL change much, and commit the list with the run's figures. The nested U
# shapes are tried on 140 rows as well. make coverage-select makes the choice
# alone, from any earlier run of the whole list and its log.
SURVEY_DIR          ?= $(BUILD_DIR)/coverage-survey
SURVEY_LOG          ?= $(SURVEY_DIR).log
SURVEY_SHORTEN      ?= $(COVERAGE_SHORTEN) '^top_(default_)?rate_nest$$:+rate_height=140'

# The survey takes every test, those added since the last selection too
coverage-survey: COVERAGE_SKIP_LATE =
coverage-survey:
	@mkdir -p $(SURVEY_DIR)
	python3 dv/verilator/coverage_run.py $(COVERAGE_RUN_FLAGS) --survey \
	  $(foreach rule,$(SURVEY_SHORTEN),--shorten $(rule)) \
	  $(SURVEY_DIR) $(COVERAGE_JOBS) $(COVERAGE_LISTS) | tee $(SURVEY_LOG); \
	  $(MAKE) --no-print-directory coverage-report COVERAGE_DIR=$(SURVEY_DIR) || true
	$(MAKE) --no-print-directory coverage-select

coverage-select:
	python3 dv/scripts/coverage_select.py --data $(SURVEY_DIR) --log $(SURVEY_LOG) \
	  --lists $(COVERAGE_LISTS) $(foreach rule,$(COVERAGE_FOLD),--fold '$(rule)') \
	  --exclusions $(COVERAGE_EXCLUSIONS) --spare $(COVERAGE_SPARE) \
	  --spare-rate $(COVERAGE_SPARE_RATE) --output $(COVERAGE_SKIP_FILE)
