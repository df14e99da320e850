# =============================================================================
# build.mk : compiler settings of the coverage builds
# =============================================================================

# Generated code is compiled at -O1, which took less than half the compile time
# of the default -Os on a file of the top level. A build whose tests run
# briefly sets MODEL_OPT=-O0.
MODEL_OPT ?= -O1
OPT_FAST  := $(MODEL_OPT)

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

# =============================================================================
# Runtime library
# =============================================================================
# Every coverage build has the same options, so the simulator's runtime is
# compiled once into an archive under RUNTIME_DIR, in a folder named by its
# compile flags, and each model is linked against it. The model's own make is
# then run with VM_GLOBAL_FAST and VM_GLOBAL_SLOW set empty, so that it does
# not compile the runtime again. That took about 13 s of processor time in each
# build.
ifneq ($(RUNTIME_DIR),)
RUNTIME_FLAGS   := $(OPT_GLOBAL) $(CXXFLAGS) $(CPPFLAGS)
RUNTIME_KEY     := $(firstword $(shell echo '$(CXX) $(RUNTIME_FLAGS)' | md5sum))
RUNTIME_LIBRARY := $(RUNTIME_DIR)/$(RUNTIME_KEY)/libverilated.a
RUNTIME_SOURCES := $(VM_GLOBAL_FAST) $(VM_GLOBAL_SLOW)
LDLIBS          := $(RUNTIME_LIBRARY) $(LDLIBS)

.PHONY: runtime
runtime: $(RUNTIME_LIBRARY)

# Built in a scratch folder and moved in at the end, because two builds can
# start at once
$(RUNTIME_LIBRARY):
	@test -n "$(RUNTIME_SOURCES)" || { echo "runtime: no runtime sources listed"; exit 1; }
	scratch=$@.$$$$; rm -rf $$scratch; mkdir -p $$scratch; status=0; \
	for name in $(RUNTIME_SOURCES); do \
	  $(CXX) $(RUNTIME_FLAGS) -c -o $$scratch/$$name.o $(VERILATOR_ROOT)/include/$$name.cpp || status=1; \
	done; \
	test $$status = 0 && $(AR) -rcs $$scratch/lib.a $$scratch/*.o && mv $$scratch/lib.a $@ || status=1; \
	rm -rf $$scratch; exit $$status
endif
