# =============================================================================
# tools.mk : commands of the simulator, synthesis and equivalence tools
# =============================================================================

# Simulation of one test: tools/sim.sh FILE_LIST TOP SEED RANDOM_MODULES ARGS
SIM_BIN       ?= poppy
SIM_WRAPPER    = tools/sim.sh

# Elaboration check: $(call ELAB_CMD,file-list,top,defines)
ELAB_BIN      ?= gatesyn
ELAB_CMD       = $(ELAB_BIN) lint --top $(2) --rules chip --no-latches $(3) -f $(1)

# Tool versions for the record
TOOL_VERSIONS  = $(SIM_BIN) --version; $(ELAB_BIN) --version
