# =============================================================================
# pnr.mk : layout with gatesyn, laypnr and eqcheck
# =============================================================================
# make pnr                        every block in PNR_BLOCKS, their proofs, then
#                                 the table
# make pnr-block BLOCK=regs       one block (a unit name, or top)
# make pnr-eq BLOCK=regs          its routed netlist proved against the RTL
# make pnr-report                 one line a block from the finished runs
# The layout build is the default build at 2,048 pixels and 2,048 labels
# (PNR_BUILD=minimal for the other). The labeler and the equivalence table
# are laid out together as label_core. Each block lands in
# $(PNR_DIR)/<module>/: synth/ holds the netlist, eq/ the proof, and the
# flow's logs, reports and results lie beside them. signoff.txt in the
# reports holds the figures of the table, and syn/pnr/pnr_table.py reads it.

PNR_BIN      ?= $(shell command -v laypnr)
PNR_FLOW     ?= $(SYN_FLOW)
PNR_CONFIG   := $(abspath syn/pnr/config.mk)
PNR_SIGNOFF  := $(abspath syn/pnr/signoff.tcl)
PNR_DIR      ?= $(abspath $(BUILD_DIR)/pnr)
PNR_CORES    ?= $(shell nproc)
PNR_BUILD    ?= default
PNR_DEFS     ?= USK_MAX_WIDTH=2048 USK_LABELS=2048
PNR_TARGET   ?= finish
PNR_TABLE    := syn/pnr/pnr_table.py
PNR_BLOCKS   ?= label_core feature_store completion ingress gray_stage morph histogram \
                label_image context classifier run_encoder record_dma regs error_log

# Options of laypnr itself, passed to the flow as its variables. The port
# delays of syn/usk_top.sdc refer to the virtual clock clk_io, which the hook
# keeps at the latency of the block's own tree. The flow installed here does
# not act on PNR_ALIGN_VIRTUAL_CLOCKS, so the hook runs at each step that
# times the design.
PNR_OPTIONS  ?= PNR_EFFORT=$(or $(PNR_EFFORT_$(1)),normal)
PNR_HOOK     := $(abspath tools/pnr_hooks.tcl)
PNR_HOOKS    := PRE_FLOORPLAN PRE_GLOBAL_PLACE PRE_RESIZE PRE_CTS PRE_GLOBAL_ROUTE \
                PRE_DETAIL_ROUTE PRE_FINAL_REPORT PRE_SIGNOFF

# Completion is laid out at high effort. This was set for a ready path from
# an input to an output that is now cut by a register, and is kept so that
# the figures of the README are those that this file reproduces.
PNR_EFFORT_completion := high

pnr_design  = $(if $(filter top,$(1)),usk_top,$(call syn_top,$(1)))
pnr_sources = $(if $(filter top,$(1)),-f rtl/usk.f,$(call syn_sources,$(1)))
pnr_home    = $(PNR_DIR)/$(call pnr_design,$(1))
pnr_results = $(call pnr_home,$(1))/results/asap7/$(call pnr_design,$(1))/base
pnr_reports = $(call pnr_home,$(1))/reports/asap7/$(call pnr_design,$(1))/base
pnr_check   = @test "$(1)" = top -o -n "$(SYN_LIST_$(1))" || \
                { echo "BLOCK must be top or one of: $(SYN_UNITS)"; exit 1; }

# One call of the flow in the block's folder
pnr_flow    = cd $(call pnr_home,$(1)) && \
              $(MAKE) --no-print-directory -f $(PNR_FLOW)/Makefile \
              DESIGN_CONFIG=$(PNR_CONFIG) DESIGN_NAME=$(call pnr_design,$(1)) \
              PNR_DIR=$(PNR_DIR) FLOW_HOME=$(PNR_FLOW) OPENROAD_EXE=$(PNR_BIN) \
              NUM_CORES=$(PNR_CORES) $(PNR_OPTIONS) \
              $(foreach hook,$(PNR_HOOKS),$(hook)_TCL=$(PNR_HOOK)) \
              -o $(call pnr_results,$(1))/1_2_yosys.v \
              -o $(call pnr_results,$(1))/1_2_yosys.sdc

ifeq ($(filter $(PNR_BUILD),$(BUILDS)),)
$(error PNR_BUILD must be one of: $(BUILDS))
endif

.PHONY: pnr pnr-block pnr-eq pnr-report

# A failed proof does not stop the other blocks, and the table reports it.
pnr: $(addprefix pnr-block-,$(PNR_BLOCKS))
	@for block in $(PNR_BLOCKS); do \
	  $(MAKE) --no-print-directory pnr-eq-$$block || echo "pnr-eq-$$block failed"; \
	done
	@$(MAKE) --no-print-directory pnr-report

pnr-block: pnr-block-$(BLOCK)

pnr-eq: pnr-eq-$(BLOCK)

# =============================================================================
# Netlist at the layout size
# =============================================================================
pnr-synth-% pnr-eq-%: SYN_DEFS = USK_ASAP7_MACROS $(DEFS_$(PNR_BUILD)) $(PNR_DEFS)

# A netlist is kept while its defines are the same and no source, wrapper or
# constraint is newer. The defines and the time taken lie beside it.
pnr_netlist = $(call pnr_home,$(1))/synth/$(call pnr_design,$(1)).v
pnr_stamp   = $(call pnr_home,$(1))/synth/defines.txt
pnr_fresh   = test -f $(call pnr_netlist,$(1)) -a -f $(call pnr_stamp,$(1)) && \
              test "$$(cat $(call pnr_stamp,$(1)))" = "$(SYN_DEFS)" && \
              test -z "$$(find rtl syn/wrappers $(SYN_SDC) $(SYN_SCRIPT) -type f \
                -newer $(call pnr_netlist,$(1)) | head -n 1)"

pnr-synth-%:
	$(call pnr_check,$*)
	@if $(call pnr_fresh,$*); then \
	  echo "$(call pnr_netlist,$*) is up to date"; \
	else \
	  rm -f $(call pnr_stamp,$*); \
	  mkdir -p $(call pnr_home,$*) && date +%s > $(call pnr_home,$*)/synth_start.txt && \
	  $(MAKE) --no-print-directory pnr-synth-run-$* && \
	  echo "synth $$(( $$(date +%s) - $$(cat $(call pnr_home,$*)/synth_start.txt) )) s" \
	    > $(call pnr_home,$*)/synth_time.txt && \
	  echo "$(SYN_DEFS)" > $(call pnr_stamp,$*); \
	fi

pnr-synth-run-%: SYN_DEFS = USK_ASAP7_MACROS $(DEFS_$(PNR_BUILD)) $(PNR_DEFS)

pnr-synth-run-%:
	$(call syn_run,$(call pnr_design,$*),$(call pnr_home,$*)/synth,$(call pnr_sources,$*),-stages)

# =============================================================================
# Flow from the netlist to GDS
# =============================================================================
# The flow's own synthesis step is skipped by handing it the netlist and SDC
# as finished results, marked old (-o) so that make never remakes them. The
# figures are gathered also from a layout that failed in its last steps.
# PNR_RESUME=1 keeps the finished steps of the last run and goes on from them.
pnr-block-%: pnr-synth-%
ifeq ($(PNR_RESUME),)
	@rm -rf $(addprefix $(call pnr_home,$*)/,logs objects reports results)
	@mkdir -p $(call pnr_results,$*)
	cp -p $(call pnr_home,$*)/synth/$(call pnr_design,$*).v $(call pnr_results,$*)/1_2_yosys.v
	cp -p $(SYN_SDC) $(call pnr_results,$*)/1_2_yosys.sdc
endif
	@status=0; \
	/usr/bin/time -f 'wall %e s, peak %M kB' -o $(call pnr_home,$*)/time.txt \
	  sh -c '$(call pnr_flow,$*) $(PNR_TARGET) > flow.log 2>&1' \
	  || { tail -n 30 $(call pnr_home,$*)/flow.log; status=1; }; \
	( $(call pnr_flow,$*) run RUN_SCRIPT=$(PNR_SIGNOFF) RUN_LOG_NAME_STEM=signoff > /dev/null 2>&1 ) \
	  || echo "signoff report failed, see $(call pnr_home,$*)/logs"; \
	cat $(call pnr_reports,$*)/signoff.txt $(call pnr_home,$*)/time.txt; \
	exit $$status

# =============================================================================
# Equivalence of a routed netlist
# =============================================================================
# The proof has two parts, each run by eqcheck in its own folder with the
# inputs one folder below. eq/rtl/ proves the layout-size netlist against the
# RTL from reset, guided by the stages of that synthesis. eq/route/ proves the
# routed netlist against that netlist register by register, as layout renames
# and moves no register. result.txt keeps both exit codes (0 equal, 1 not
# equal, 2 no answer, above 2 not run) for the table.
pnr_eq_libs = [$(subst $(syn_space),$(syn_comma) ,$(patsubst %,'%',$(SYN_STD_LIBS) $(SYN_MACRO_LIBS)))]
pnr_eq_run  = ( cd $(1) && $(EQ_BIN) --config job.yaml > run_log.txt 2>&1; \
                echo "$(2) $$?" >> ../result.txt; tail -n 1 run_log.txt )

pnr-eq-%:
	$(call pnr_check,$*)
	@rm -rf $(call pnr_home,$*)/eq
	@mkdir -p $(call pnr_home,$*)/eq/rtl/in $(call pnr_home,$*)/eq/route/in
	cp -p $(call pnr_netlist,$*) $(call pnr_home,$*)/eq/rtl/in/synth.v
	cp -rp $(call pnr_home,$*)/synth/stages $(call pnr_home,$*)/eq/rtl/in/stages
	$(SYN_BIN) ref --top $(call pnr_design,$*) $(addprefix -D,$(SYN_DEFS)) \
	  $(addprefix --lib ,$(SYN_MACRO_LIBS)) -o $(call pnr_home,$*)/eq/rtl/in/ref.v \
	  --findings $(call pnr_home,$*)/eq/rtl/in/findings.txt \
	  $(call pnr_sources,$*) > $(call pnr_home,$*)/eq/rtl/ref_log.txt 2>&1 \
	  || { tail -n 20 $(call pnr_home,$*)/eq/rtl/ref_log.txt; exit 1; }
	@{ echo "input_paths:"; \
	   echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	   echo "  - ['in/synth.v', 'in/ref.v.boxes']"; \
	   echo "verilog_design1_top: '$(call pnr_design,$*)'"; \
	   echo "verilog_design2_top: '$(call pnr_design,$*)'"; \
	   echo "liberty_files: $(pnr_eq_libs)"; \
	   echo "mode: replace"; \
	   echo "golden_x: free"; \
	   echo "coarse_cells: true"; \
	   echo "clock: ['clk']"; \
	   echo "reset: {rst_n: 0}"; \
	   echo "reset_cycles: 2"; \
	   echo "hints: ['in/stages']"; \
	   echo "report_json: report.json"; \
	   echo "log_file: eq_log.txt"; \
	   echo "budget_wall_s: $(EQ_WALL)"; \
	   echo "threads: $(PNR_CORES)"; \
	 } > $(call pnr_home,$*)/eq/rtl/job.yaml
	cp -p $(call pnr_netlist,$*) $(call pnr_home,$*)/eq/route/in/synth.v
	cp -p $(call pnr_results,$*)/6_final.v $(call pnr_home,$*)/eq/route/in/routed.v
	@{ echo "input_paths:"; \
	   echo "  - ['in/synth.v']"; \
	   echo "  - ['in/routed.v']"; \
	   echo "verilog_design1_top: '$(call pnr_design,$*)'"; \
	   echo "verilog_design2_top: '$(call pnr_design,$*)'"; \
	   echo "liberty_files: $(pnr_eq_libs)"; \
	   echo "registers: paired"; \
	   echo "clock: ['clk']"; \
	   echo "report_json: report.json"; \
	   echo "log_file: eq_log.txt"; \
	   echo "budget_wall_s: $(EQ_WALL)"; \
	   echo "threads: $(PNR_CORES)"; \
	 } > $(call pnr_home,$*)/eq/route/job.yaml
	@$(call pnr_eq_run,$(call pnr_home,$*)/eq/route,route)
	@$(call pnr_eq_run,$(call pnr_home,$*)/eq/rtl,rtl)
	@! grep -qv ' 0$$' $(call pnr_home,$*)/eq/result.txt

# =============================================================================
# Table of the finished blocks
# =============================================================================
pnr-report:
	python3 $(PNR_TABLE) --dir $(PNR_DIR) \
	  $(foreach block,$(PNR_BLOCKS),$(call pnr_design,$(block)))
