# =============================================================================
# pnr.mk : layout with gatesyn, laypnr and eqcheck
# =============================================================================
# make pnr                        every block in PNR_BLOCKS, then the table
# make pnr-block BLOCK=regs       one block (a unit name, or top)
# make pnr-eq BLOCK=regs          its routed netlist proved against the RTL
# make pnr-report                 one line a block from the finished runs
# The layout build is the minimal build at 2,048 pixels and 2,048 labels.
# Each block lands in $(PNR_DIR)/<module>/: synth/ holds the netlist, eq/ the
# proof, and the flow's logs, reports and results lie beside them.
# signoff.txt in the reports holds the figures of the table.

PNR_BIN      ?= $(shell command -v laypnr)
PNR_FLOW     ?= $(SYN_FLOW)
PNR_CONFIG   := $(abspath syn/pnr/config.mk)
PNR_SIGNOFF  := $(abspath syn/pnr/signoff.tcl)
PNR_DIR      ?= $(abspath $(BUILD_DIR)/pnr)
PNR_CORES    ?= $(shell nproc)
PNR_DEFS     ?= USK_MAX_WIDTH=2048 USK_LABELS=2048
PNR_TARGET   ?= finish
PNR_BLOCKS   ?= record_dma regs classifier run_encoder ingress error_log completion \
                context feature_store labeler equiv_table

# Options of laypnr itself, passed to the flow as its variables
PNR_OPTIONS  ?= PNR_EFFORT=normal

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
              -o $(call pnr_results,$(1))/1_2_yosys.v \
              -o $(call pnr_results,$(1))/1_2_yosys.sdc

.PHONY: pnr pnr-block pnr-eq pnr-report

pnr: $(addprefix pnr-block-,$(PNR_BLOCKS))
	@$(MAKE) --no-print-directory pnr-report

pnr-block: pnr-block-$(BLOCK)

pnr-eq: pnr-eq-$(BLOCK)

# =============================================================================
# Netlist at the layout size
# =============================================================================
pnr-synth-% pnr-eq-%: SYN_DEFS = USK_ASAP7_MACROS $(DEFS_minimal) $(PNR_DEFS)

pnr-synth-%:
	$(call pnr_check,$*)
	$(call syn_run,$(call pnr_design,$*),$(call pnr_home,$*)/synth,$(call pnr_sources,$*),-stages)

# =============================================================================
# Flow from the netlist to GDS
# =============================================================================
# The flow's own synthesis step is skipped by handing it the netlist and SDC
# as finished results, marked old (-o) so that make never remakes them. The
# figures are gathered also from a layout that failed in its last steps.
pnr-block-%: pnr-synth-%
	@rm -rf $(addprefix $(call pnr_home,$*)/,logs objects reports results)
	@mkdir -p $(call pnr_results,$*)
	cp -p $(call pnr_home,$*)/synth/$(call pnr_design,$*).v $(call pnr_results,$*)/1_2_yosys.v
	cp -p $(SYN_SDC) $(call pnr_results,$*)/1_2_yosys.sdc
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
# eqcheck runs in eq/ and reads its inputs from eq/in/. The stages of the
# layout-size synthesis guide its search.
pnr-eq-%:
	$(call pnr_check,$*)
	@rm -rf $(call pnr_home,$*)/eq
	@mkdir -p $(call pnr_home,$*)/eq/in
	cp -p $(call pnr_results,$*)/6_final.v $(call pnr_home,$*)/eq/in/routed.v
	cp -rp $(call pnr_home,$*)/synth/stages $(call pnr_home,$*)/eq/in/stages
	$(SYN_BIN) ref --top $(call pnr_design,$*) $(addprefix -D,$(SYN_DEFS)) \
	  $(addprefix --lib ,$(SYN_MACRO_LIBS)) -o $(call pnr_home,$*)/eq/in/ref.v \
	  --findings $(call pnr_home,$*)/eq/in/findings.txt \
	  $(call pnr_sources,$*) > $(call pnr_home,$*)/eq/ref_log.txt 2>&1 \
	  || { tail -n 20 $(call pnr_home,$*)/eq/ref_log.txt; exit 1; }
	@{ echo "input_paths:"; \
	   echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	   echo "  - ['in/routed.v', 'in/ref.v.boxes']"; \
	   echo "verilog_design1_top: '$(call pnr_design,$*)'"; \
	   echo "verilog_design2_top: '$(call pnr_design,$*)'"; \
	   echo "liberty_files: [$(subst $(syn_space),$(syn_comma) ,$(patsubst %,'%',$(SYN_STD_LIBS) $(SYN_MACRO_LIBS)))]"; \
	   echo "mode: replace"; \
	   echo "golden_x: free"; \
	   echo "coarse_cells: true"; \
	   echo "clock: ['clk']"; \
	   echo "hints: ['in/stages']"; \
	   echo "report_json: report.json"; \
	   echo "log_file: eq_log.txt"; \
	   echo "budget_wall_s: $(EQ_WALL)"; \
	 } > $(call pnr_home,$*)/eq/job.yaml
	cd $(call pnr_home,$*)/eq && $(EQ_BIN) --config job.yaml

# =============================================================================
# Table of the finished blocks
# =============================================================================
pnr-report:
	@printf '%-20s %8s %6s %8s %5s %9s %9s %9s %9s %8s\n' block cells macros unrouted drc \
	  setup_WC hold_WC setup_BC hold_BC wall_s
	@for design in $(foreach block,$(PNR_BLOCKS),$(call pnr_design,$(block))); do \
	  file=$(PNR_DIR)/$$design/reports/asap7/$$design/base/signoff.txt; \
	  test -f $$file || { printf '%-20s not laid out\n' $$design; continue; }; \
	  wall=$$(sed -n 's/^wall \([0-9.]*\) s.*/\1/p' $(PNR_DIR)/$$design/time.txt); \
	  awk -v wall="$$wall" '{value[$$1] = $$2} END { \
	    printf "%-20s %8s %6s %8s %5s %9s %9s %9s %9s %8.0f\n", value["design"], \
	      value["cells"], value["macros"], value["unrouted_nets"], value["route_drc"], \
	      value["setup_ws_WC"], value["hold_ws_WC"], value["setup_ws_BC"], \
	      value["hold_ws_BC"], wall}' $$file; \
	done
