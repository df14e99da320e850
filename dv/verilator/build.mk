# =============================================================================
# build.mk : compiler settings of the coverage builds
# =============================================================================

# Generated code is compiled at -O1, which took less than half the compile time
# of the default -Os on a file of the top level.
OPT_FAST := -O1

# Test code is compiled like the slow-path files (no optimisation, with their
# precompiled header). The test entries of the top-level testbench are
# coroutines of up to 50,000 lines each, and optimising them costs more than
# the test runs gain. Any other file over 4 MB is treated the same way.
SLOW_SOURCES  := $(shell grep -l '__VnoInFunc_run_' *.cpp 2>/dev/null) \
                 $(shell find . -maxdepth 1 -name '*.cpp' -size +4M)
LARGE_OBJECTS := $(sort $(patsubst ./%,%,$(SLOW_SOURCES:.cpp=.o)))
$(LARGE_OBJECTS): $(VK_PCH_H).slow.gch
$(LARGE_OBJECTS): private OPT_FAST := $(OPT_SLOW)
$(LARGE_OBJECTS): private VK_PCH_I_FAST := $(VK_PCH_I_SLOW)
