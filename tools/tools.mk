# =============================================================================
# tools.mk : commands of the simulator, synthesis and equivalence tools
# =============================================================================

# Simulation of one test: tools/sim.sh FILE_LIST TOP SEED RANDOM_MODULES ARGS
SIM_BIN       ?= poppy
SIM_WRAPPER    = tools/sim.sh

# Threads of one test and the build cache
# Tests run side by side at about one job per core, where poppy's extra
# threads only add processor time.
SIM_THREADS   ?= 1
SIM_CACHE     ?= $(BUILD_DIR)/sim_cache
SIM_ENV        = SIM_BIN=$(SIM_BIN) SIM_WRAPPER=$(SIM_WRAPPER) SIM_THREADS=$(SIM_THREADS) \
                 SIM_CACHE=$(SIM_CACHE) SIM_ERROR_PATTERN='$(SIM_ERROR_PATTERN)'

# Error lines of a run
# poppy starts the line of every $error and failed assertion with "ERROR:"
# and that of $fatal with "FATAL:", and exits 1 after either.
SIM_ERROR_PATTERN = ^(ERROR|FATAL):

# Elaboration check: $(call ELAB_CMD,file-list,top,defines)
ELAB_BIN      ?= gatesyn
ELAB_CMD       = $(ELAB_BIN) lint --top $(2) --rules chip --no-latches $(3) -f $(1)

# Tool versions for the record
TOOL_VERSIONS  = $(SIM_BIN) --version; $(ELAB_BIN) --version

# Presence check of the tools that lint, elab, test and mutants call. The
# synthesis, equivalence and layout targets stay out of CI.
CI_TOOLS       = $(SIM_BIN) $(ELAB_BIN)
TOOL_CHECK     = missing=; for tool in $(CI_TOOLS); do \
                   command -v $$tool >/dev/null 2>&1 || missing="$$missing $$tool"; \
                 done; \
                 if [ -n "$$missing" ]; then echo "missing tools:$$missing"; exit 1; fi; \
                 echo "tools found: $(CI_TOOLS)"
