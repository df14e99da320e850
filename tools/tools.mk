# =============================================================================
# tools.mk : commands of the simulator, synthesis and equivalence tools
# =============================================================================

# Simulation: $(call SIM_CMD,file-list,top,seed,extra-options)
SIM_BIN       ?= poppy
SIM_CMD        = $(SIM_BIN) sim -f $(1) --top $(2) --seed $(3) $(4)
SIM_RANDOM    ?= --two-state=random:$(1) --two-state-module $(2)

# Elaboration check: $(call ELAB_CMD,file-list,top,defines)
ELAB_BIN      ?= gatesyn
ELAB_CMD       = $(ELAB_BIN) lint --top $(2) --rules chip --no-latches $(3) -f $(1)

# Tool versions for the record
TOOL_VERSIONS  = $(SIM_BIN) --version; $(ELAB_BIN) --version
