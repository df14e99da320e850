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
                label_image context classifier run_encoder record_dma regs error_log \
                relabel

# Options of laypnr itself, passed to the flow as its variables. The port
# delays of syn/usk_top.sdc refer to the virtual clock clk_io, which the hook
# keeps at the latency of the block's own tree. The flow installed here does
# not act on PNR_ALIGN_VIRTUAL_CLOCKS, so the hook runs at each step that
# times the design.
PNR_OPTIONS  ?= PNR_EFFORT=$(or $(PNR_EFFORT_$(1)),normal)
PNR_HOOK     := $(abspath tools/pnr_hooks.tcl)
PNR_HOOKS    := PRE_FLOORPLAN PRE_GLOBAL_PLACE PRE_RESIZE PRE_CTS PRE_GLOBAL_ROUTE \
                PRE_DETAIL_ROUTE PRE_FINAL_REPORT PRE_SIGNOFF

# Completion is laid out at high effort, the setting of the layout whose
# figures the README gives.
PNR_EFFORT_completion := high

# Blocks whose RTL proof gave no answer flat are proved module by module.
# Their layout-size netlist keeps these modules with the ports of their text,
# each module is proved against its own RTL, and the block's top against its
# RTL with the kept modules as black boxes on both sides.
PNR_KEEP_ingress       := usk_ingress_port usk_ingress_frame usk_ingress_inject usk_ingress_errq
PNR_KEEP_run_encoder   := usk_run_window usk_run_feature usk_run_accum
PNR_KEEP_gray_stage    := usk_gray_window usk_gray_filter usk_gray_extreme
PNR_KEEP_label_image   := usk_limg_writer usk_limg_banks usk_limg_pass usk_limg_port
PNR_KEEP_feature_store := usk_feat_delta usk_feat_sched usk_feat_banks usk_feat_apply usk_feat_acc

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

pnr_keep    = $(PNR_KEEP_$(1))

# A netlist is kept while its defines are the same and no source, wrapper or
# constraint is newer. The defines and the time taken lie beside it.
pnr_netlist = $(call pnr_home,$(1))/synth/$(call pnr_design,$(1)).v
pnr_stamp   = $(call pnr_home,$(1))/synth/defines.txt
pnr_fresh   = test -f $(call pnr_netlist,$(1)) -a -f $(call pnr_stamp,$(1)) && \
              test "$$(cat $(call pnr_stamp,$(1)))" = "$(SYN_DEFS) $(call pnr_keep,$(1))" && \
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
	  echo "$(SYN_DEFS) $(call pnr_keep,$*)" > $(call pnr_stamp,$*); \
	fi

pnr-synth-run-%: SYN_DEFS = USK_ASAP7_MACROS $(DEFS_$(PNR_BUILD)) $(PNR_DEFS)

pnr-synth-run-%:
	$(call syn_run,$(call pnr_design,$*),$(call pnr_home,$*)/synth,$(call pnr_sources,$*),-stages $(addprefix -keep ,$(call pnr_keep,$*)))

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
# RTL from reset, guided by the stages of that synthesis. Where the block
# keeps modules, eq/rtl_<module>/ proves each of them against its own RTL,
# and eq/rtl/ the top with them as black boxes. A register that synthesis
# found constant is thus proved constant from reset in the RTL, never
# assumed. eq/route/ proves the routed netlist against the layout-size one
# register by register, as layout renames and moves no register. result.txt
# keeps every exit code (0 equal, 1 not equal, 2 no answer, above 2 not run)
# for the table.
pnr_eq_libs = [$(subst $(syn_space),$(syn_comma) ,$(patsubst %,'%',$(SYN_STD_LIBS) $(SYN_MACRO_LIBS)))]
pnr_eq_run  = ( cd $(1) && $(EQ_BIN) --config job.yaml > run_log.txt 2>&1; \
                echo "$(2) $$?" >> ../result.txt; echo "$(2): $$(tail -n 1 run_log.txt)" )

# Netlist without the kept modules, whose ports then come from the boxes
pnr_strip   = awk -v drop="$(2)" 'BEGIN { split(drop, names, " "); \
                for (i in names) kept[names[i]] = 1 } \
                /^module / { name = $$2; sub(/\(.*/, "", name); skip = (name in kept) } \
                !skip { print } /^endmodule/ { skip = 0 }' $(1)

# One RTL proof: folder, top module, kept modules that are boxes in it. A
# module without a clock or reset port is proved without that key. Where the
# reference's findings name an x (such as a read past the end of a memory),
# the netlist may take any value there, so such a job gets golden_x:
# dont_care, which its pass line names.
pnr_eq_rtl  = mkdir -p $(1)/in && \
              cp -rp $(call pnr_home,$*)/synth/stages $(1)/in/stages && \
              { $(SYN_BIN) ref --top $(2) $(addprefix -D,$(SYN_DEFS)) \
                $(addprefix --lib ,$(SYN_MACRO_LIBS)) $(addprefix --blackbox ,$(3)) \
                -o $(1)/in/ref.v --findings $(1)/in/findings.txt \
                $(call pnr_sources,$*) > $(1)/ref_log.txt 2>&1 \
                || { tail -n 20 $(1)/ref_log.txt; exit 1; }; } && \
              $(call pnr_strip,$(call pnr_netlist,$*),$(3)) > $(1)/in/synth.v && \
              { echo "input_paths:"; \
                echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
                echo "  - ['in/synth.v', 'in/ref.v.boxes']"; \
                echo "verilog_design1_top: '$(2)'"; \
                echo "verilog_design2_top: '$(2)'"; \
                echo "liberty_files: $(pnr_eq_libs)"; \
                echo "mode: replace"; \
                if grep -q '^x ' $(1)/in/findings.txt; then echo "golden_x: dont_care"; \
                else echo "golden_x: free"; fi; \
                echo "coarse_cells: true"; \
                if grep -q '^ *input clk;' $(1)/in/ref.v; then echo "clock: ['clk']"; fi; \
                if grep -q '^ *input rst_n;' $(1)/in/ref.v; then \
                  echo "reset: {rst_n: 0}"; echo "reset_cycles: 2"; fi; \
                echo "hints: ['in/stages']"; \
                echo "report_json: report.json"; \
                echo "log_file: eq_log.txt"; \
                echo "budget_wall_s: $(EQ_WALL)"; \
                echo "threads: $(PNR_CORES)"; \
              } > $(1)/job.yaml

pnr-eq-%:
	$(call pnr_check,$*)
	@rm -rf $(call pnr_home,$*)/eq
	@$(foreach module,$(call pnr_keep,$*),$(call pnr_eq_rtl,$(call pnr_home,$*)/eq/rtl_$(module),$(module),$(filter-out $(module),$(call pnr_keep,$*))) && ) true
	@$(call pnr_eq_rtl,$(call pnr_home,$*)/eq/rtl,$(call pnr_design,$*),$(call pnr_keep,$*))
	@for module in $(call pnr_keep,$*); do \
	  $(call pnr_eq_run,$(call pnr_home,$*)/eq/rtl_$$module,rtl_$$module); \
	done
	@$(call pnr_eq_run,$(call pnr_home,$*)/eq/rtl,rtl)
	@mkdir -p $(call pnr_home,$*)/eq/route/in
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
	@! grep -qv ' 0$$' $(call pnr_home,$*)/eq/result.txt

# =============================================================================
# Table of the finished blocks
# =============================================================================
pnr-report:
	python3 $(PNR_TABLE) --dir $(PNR_DIR) \
	  $(foreach block,$(PNR_BLOCKS),$(call pnr_design,$(block)))
