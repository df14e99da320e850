# =============================================================================
# gls.mk : gate-level simulation of the synthesized top in Poppy
# =============================================================================
# make gls          netlist of the build at full size, then the top-level
#                   smoke test on it
# make gls-reset    the same netlist from X through reset, control outputs
#                   checked for known values
# make gls-synth    the netlist alone
# GLS_BUILD=default takes the default build instead of the minimal one,
# GLS_SIZE=layout the layout size (2,048 pixels and 2,048 labels) instead of
# the full size, and GLS_TEST=name another top-level test.
# Results land in $(GLS_DIR): synth/ holds the netlist and its reports,
# <test>.log and reset.log the runs, and *_time.txt their times.

# The full size is the default, because the smoke test reads back the set
# registers at their full field widths, which a narrower build lacks.
GLS_BUILD       ?= minimal
GLS_SIZE        ?= full
GLS_DEFS_full   :=
GLS_DEFS_layout := USK_MAX_WIDTH=2048 USK_LABELS=2048
GLS_DEFS         = $(GLS_DEFS_$(GLS_SIZE))
GLS_DIR         ?= $(BUILD_DIR)/gls/$(GLS_BUILD)_$(GLS_SIZE)
GLS_TEST        ?= smoke
GLS_NETLIST      = $(GLS_DIR)/synth/usk_top.v
GLS_SEED        ?= 1
GLS_THREADS     ?= $(shell nproc)
GLS_RESET       ?= 16
GLS_IDLE        ?= 4000

# ASAP7 cell models (RVT, typical) without timing: the netlist runs at zero
# delay from X, and the macros run on their behavioural models.
GLS_CELL_DIR     = $(SYN_FLOW)/platforms/asap7/verilog/stdcell
GLS_CELLS        = $(wildcard $(GLS_CELL_DIR)/asap7sc7p5t_*_RVT_*.v) $(GLS_CELL_DIR)/empty.v
GLS_SIM          = $(SIM_BIN) sim -nospecify --timescale 1ns/1ps --threads $(GLS_THREADS) \
                   --seed $(GLS_SEED) $(addprefix -v ,$(GLS_CELLS)) \
                   $(addprefix +define+,USK_GATE_LEVEL $(DEFS_$(GLS_BUILD)) $(GLS_DEFS))

ifeq ($(filter $(GLS_BUILD),$(BUILDS)),)
$(error GLS_BUILD must be one of: $(BUILDS))
endif

.PHONY: gls gls-reset gls-synth

# =============================================================================
# Netlist
# =============================================================================
gls-synth: $(GLS_NETLIST)

$(GLS_NETLIST): $(wildcard rtl/*.f rtl/*/*.sv)
	@mkdir -p $(GLS_DIR)
	/usr/bin/time -f 'wall %e s, peak %M kB' -o $(GLS_DIR)/synth_time.txt \
	  $(MAKE) --no-print-directory gls-synth-run GLS_DIR=$(GLS_DIR)
	@cat $(GLS_DIR)/synth_time.txt

.PHONY: gls-synth-run
gls-synth-run: SYN_DEFS = USK_ASAP7_MACROS $(DEFS_$(GLS_BUILD)) $(GLS_DEFS)
gls-synth-run:
	$(call syn_run,usk_top,$(GLS_DIR)/synth,-f rtl/usk.f)

# =============================================================================
# Top-level test on the netlist
# =============================================================================
# The testbench drives and checks the ports only, so it runs around the
# netlist, compiled for the same width and label count. USK_GATE_LEVEL
# takes out its one probe of internal flags, whose test then fails.
gls: $(GLS_NETLIST)
	/usr/bin/time -f 'wall %e s, peak %M kB' -o $(GLS_DIR)/$(GLS_TEST)_time.txt \
	  $(GLS_SIM) -f dv/gls/gls_top.f $(GLS_NETLIST) --top tb_usk \
	  +test=$(GLS_TEST) +seed=$(GLS_SEED) > $(GLS_DIR)/$(GLS_TEST).log 2>&1 \
	  || { tail -n 30 $(GLS_DIR)/$(GLS_TEST).log; cat $(GLS_DIR)/$(GLS_TEST)_time.txt; exit 1; }
	@cat $(GLS_DIR)/$(GLS_TEST)_time.txt
	@grep -q '^PASS' $(GLS_DIR)/$(GLS_TEST).log && ! grep -q '^FAIL' $(GLS_DIR)/$(GLS_TEST).log \
	  || { tail -n 30 $(GLS_DIR)/$(GLS_TEST).log; exit 1; }
	@grep -E '^(PASS|FAIL)' $(GLS_DIR)/$(GLS_TEST).log

# =============================================================================
# Reset from X
# =============================================================================
gls-reset: $(GLS_NETLIST)
	/usr/bin/time -f 'wall %e s, peak %M kB' -o $(GLS_DIR)/reset_time.txt \
	  $(GLS_SIM) -f dv/gls/gls_reset.f $(GLS_NETLIST) --top usk_gls_reset_tb \
	  +reset_cycles=$(GLS_RESET) +idle_cycles=$(GLS_IDLE) > $(GLS_DIR)/reset.log 2>&1 \
	  || { tail -n 30 $(GLS_DIR)/reset.log; cat $(GLS_DIR)/reset_time.txt; exit 1; }
	@cat $(GLS_DIR)/reset_time.txt
	@grep -q '^PASS' $(GLS_DIR)/reset.log && ! grep -q '^FAIL' $(GLS_DIR)/reset.log \
	  || { tail -n 30 $(GLS_DIR)/reset.log; exit 1; }
	@grep -E '^(PASS|FAIL)' $(GLS_DIR)/reset.log
