# =============================================================================
# Makefile : lint, test and elaboration of Ustka-CCL
# =============================================================================

include tools/tools.mk

BUILD_DIR   ?= build
JOBS        ?= $(shell nproc)
TOP         := usk_top

# Shipped builds and their options
# The default build has every option on and the minimal build has none. The
# builds "stages" (gray stage and morphology only) and "stats" (every option
# but the label image) are checked as well, because each option can be left
# out on its own. The relabel engine needs the label image, so every build
# without it leaves the engine out too.
BUILDS       := default minimal stages stats
DEFS_minimal := USK_GRAY_STAGE=0 USK_MORPH=0 USK_GRAY_STATS=0 USK_LABEL_IMAGE=0 USK_RELABEL=0
DEFS_stages  := USK_GRAY_STATS=0 USK_LABEL_IMAGE=0 USK_RELABEL=0
DEFS_stats   := USK_LABEL_IMAGE=0 USK_RELABEL=0
DEFS_default :=

plusdefs     = $(addprefix +define+,$(DEFS_$(1)))
dashdefs     = $(addprefix -D,$(DEFS_$(1)))

.PHONY: all lint test test-release test-full test-times elab clean versions check-tools
all: lint test elab

# =============================================================================
# Lint
# =============================================================================
lint: $(addprefix lint-,$(BUILDS))

lint-%:
	verilator --lint-only -Wall --top-module $(TOP) $(call dashdefs,$*) rtl/lint/usk_waivers.vlt \
	  -f rtl/usk.f -f rtl/usk_chk.f
	slang --top $(TOP) $(call dashdefs,$*) -f rtl/usk.f -f rtl/usk_chk.f \
	  -Werror --error-limit=20

# =============================================================================
# Tests
# =============================================================================
# CI runs dv/tests.list. The release list holds the longest tests and the
# repeats of CI tests in other builds, and runs before a release. Every
# target runs in the same folder, so make test-times takes the last run of
# any of them. The longest tests start first, weighed by the previous run in
# the build folder or else by dv/tests.times. The known-failure reader is
# checked first, because a wrong verdict would pass a failing test.
TEST_LISTS  := dv/tests.list dv/tests_release.list
TEST_DIR    := $(BUILD_DIR)/test
run_tests    = $(SIM_ENV) TEST_TIMES=dv/tests.times KNOWN_ISSUES=doc/known_issues.rst \
               dv/scripts/run_tests.sh $(1) $(TEST_DIR) $(JOBS)

test:
	@mkdir -p $(TEST_DIR)
	dv/scripts/known_failures_check.py
	$(call run_tests,dv/tests.list)

test-release:
	@mkdir -p $(TEST_DIR)
	dv/scripts/known_failures_check.py
	$(call run_tests,dv/tests_release.list)

test-full:
	@mkdir -p $(TEST_DIR)
	dv/scripts/known_failures_check.py
	cat $(TEST_LISTS) >$(TEST_DIR)/full.list
	$(call run_tests,$(TEST_DIR)/full.list)

# Times of the last run replace their tests' entries, and the others are kept
test-times:
	dv/scripts/test_times.sh $(TEST_DIR)/times.txt dv/tests.times $(TEST_LISTS) >dv/tests.times.new
	mv dv/tests.times.new dv/tests.times

# =============================================================================
# Elaboration check
# =============================================================================
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	$(call ELAB_CMD,rtl/usk.f,$(TOP),$(call dashdefs,$*))

versions:
	@$(TOOL_VERSIONS)

check-tools:
	@$(TOOL_CHECK)

clean:
	rm -rf $(BUILD_DIR)

include dv/mutants/mutants.mk
include tools/synth.mk

# Directed test images and their expected records
.PHONY: cases
cases:
	python3 dv/tests/cases/gen_cases.py
	python3 dv/scripts/expected.py
include formal.mk
include coverage.mk
include tools/pnr.mk
