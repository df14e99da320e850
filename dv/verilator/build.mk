# =============================================================================
# build.mk : compiler settings of the coverage builds
# =============================================================================

# Generated code is compiled at -O1, which took less than half the compile time
# of the default -Os on a file of the top level.
OPT_FAST := -O1

# A testbench initial block that calls many timed tasks becomes a single
# coroutine of over 100,000 lines, and optimising it takes the compiler far
# longer than the whole test run. Files over 4 MB are therefore compiled like
# the slow-path files, at the same level and with the same precompiled header.
LARGE_OBJECTS := $(patsubst %.cpp,%.o,$(shell find . -maxdepth 1 -name '*.cpp' -size +4M))
$(LARGE_OBJECTS): $(VK_PCH_H).slow.gch
$(LARGE_OBJECTS): private OPT_FAST := $(OPT_SLOW)
$(LARGE_OBJECTS): private VK_PCH_I_FAST := $(VK_PCH_I_SLOW)
