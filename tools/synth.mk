# =============================================================================
# synth.mk : synthesis and equivalence with gatesyn and eqcheck
# =============================================================================
# make synth                      whole top, minimal build, full size
# make synth-unit UNIT=labeler    one unit (module usk_<UNIT>, or the wrapper
#                                 syn/wrappers/usk_<UNIT>_syn.sv if it exists)
# make -k synth-units             every unit in turn
# make synth-eq UNIT=record_dma   a unit's netlist proved against its RTL
# Results land in $(SYN_DIR)/<usk_top or unit>/: the netlist, summary.txt,
# paths.txt (three worst paths of the layout estimate), estimate.txt,
# checks.txt, cells.txt, memories.txt and log.txt.

SYN_BIN      ?= gatesyn
EQ_BIN       ?= eqcheck
SYN_SCRIPT   := tools/synth.tcl
SYN_SDC      ?= syn/usk_top.sdc
SYN_DIR      ?= $(BUILD_DIR)/synth
SYN_BUILD    ?= minimal
SYN_THREADS  ?= $(shell nproc)
SYN_EFFORT   ?= medium
SYN_FLOW     ?= $(FLOW_HOME)
EQ_WALL      ?= 900

syn_empty :=
syn_space := $(syn_empty) $(syn_empty)
syn_comma := ,

# =============================================================================
# ASAP7 libraries: slow corner, RVT, then the macros
# =============================================================================
SYN_LIB_DIR   = $(SYN_FLOW)/platforms/asap7/lib/NLDM
SYN_STD_LIBS  = $(addprefix $(SYN_LIB_DIR)/asap7sc7p5t_, \
                  AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
                  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
                  SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYN_MACROS    = fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 \
                fakeram7_128x64 fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 \
                fakeram7_2048x39 fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
SYN_MACRO_LIBS = $(foreach macro,$(SYN_MACROS),$(SYN_LIB_DIR)/$(macro).lib)

# The RAM wrappers map arrays over 4,096 bits to the ASAP7 macros.
SYN_DEFS      = USK_ASAP7_MACROS $(DEFS_$(SYN_BUILD))
SYN_OPTIONS   = -sdc $(SYN_SDC) -threads $(SYN_THREADS) -effort $(SYN_EFFORT) \
                $(addprefix -lib ,$(SYN_STD_LIBS) $(SYN_MACRO_LIBS)) \
                $(addprefix -define ,$(SYN_DEFS))

# =============================================================================
# Sources of each unit
# =============================================================================
SYN_COMMON             := rtl/pkg/usk_pkg.sv $(sort $(wildcard rtl/if/*.sv)) -f rtl/prim.f
SYN_LIST_ingress       := -f rtl/ingress.f
SYN_LIST_context       := -f rtl/ingress.f
SYN_LIST_classifier    := -f rtl/pixel.f
SYN_LIST_run_encoder   := -f rtl/pixel.f
SYN_LIST_labeler       := -f rtl/label.f
SYN_LIST_equiv_table   := -f rtl/label.f
SYN_LIST_feature_store := -f rtl/feat.f
SYN_LIST_completion    := -f rtl/feat.f
SYN_LIST_record_dma    := -f rtl/dma.f
SYN_LIST_regs          := rtl/regs/usk_regs_counter.sv rtl/regs/usk_regs_cam.sv \
                          rtl/regs/usk_regs.sv rtl/regs/usk_error_log.sv
SYN_LIST_error_log     := $(SYN_LIST_regs)
SYN_LIST_label_core    := -f rtl/label.f
SYN_LIST_gray_stage    := rtl/morph/usk_row_window.sv -f rtl/gray.f
SYN_LIST_morph         := -f rtl/morph.f
SYN_LIST_histogram     := -f rtl/hist.f
SYN_LIST_label_image   := rtl/ingress/usk_ingress_pkg.sv rtl/relabel/usk_relabel_pkg.sv -f rtl/limg.f
SYN_LIST_relabel       := rtl/ingress/usk_ingress_pkg.sv -f rtl/relabel.f

SYN_UNITS := ingress context classifier run_encoder labeler equiv_table label_core \
             feature_store completion record_dma regs error_log gray_stage morph \
             histogram label_image relabel

syn_wrapper = $(wildcard syn/wrappers/usk_$(1)_syn.sv)
syn_top     = $(if $(call syn_wrapper,$(1)),usk_$(1)_syn,usk_$(1))
syn_sources = $(SYN_COMMON) $(SYN_LIST_$(1)) $(call syn_wrapper,$(1))
syn_check   = @test -n "$(SYN_LIST_$(1))" || { echo "UNIT must be one of: $(SYN_UNITS)"; exit 1; }

.PHONY: synth synth-unit synth-units synth-eq

# Runs one synthesis into $(2) with its log, then prints the summary
define syn_run
	@mkdir -p $(2)
	FLOW_HOME=$(SYN_FLOW) $(SYN_BIN) $(SYN_SCRIPT) -top $(1) -out $(2) \
	  $(SYN_OPTIONS) $(4) $(3) > $(2)/log.txt 2>&1 \
	  || { tail -n 20 $(2)/log.txt; exit 1; }
	@grep -E 'FLOW-04[0-6]' $(2)/log.txt || true
	@cat $(2)/summary.txt
endef

# =============================================================================
# Whole top
# =============================================================================
synth:
	$(call syn_run,usk_top,$(SYN_DIR)/usk_top,-f rtl/usk.f)

# =============================================================================
# One unit, or all of them
# =============================================================================
synth-unit: synth-unit-$(UNIT)

synth-units: $(addprefix synth-unit-,$(SYN_UNITS))

synth-unit-%:
	$(call syn_check,$*)
	$(call syn_run,$(call syn_top,$*),$(SYN_DIR)/$*,$(call syn_sources,$*))

# =============================================================================
# Equivalence of one unit
# =============================================================================
# eqcheck runs in the job's folder and reads its inputs one folder below it.
# The stages of the synthesis guide its search.
synth-eq: synth-eq-$(UNIT)

synth-eq-%:
	$(call syn_check,$*)
	$(call syn_run,$(call syn_top,$*),$(SYN_DIR)/eq_$*/in,$(call syn_sources,$*),-stages)
	$(SYN_BIN) ref --top $(call syn_top,$*) $(addprefix -D,$(SYN_DEFS)) \
	  $(addprefix --lib ,$(SYN_MACRO_LIBS)) -o $(SYN_DIR)/eq_$*/in/ref.v \
	  --findings $(SYN_DIR)/eq_$*/in/findings.txt \
	  $(call syn_sources,$*) > $(SYN_DIR)/eq_$*/ref_log.txt 2>&1 \
	  || { tail -n 20 $(SYN_DIR)/eq_$*/ref_log.txt; exit 1; }
	@{ echo "input_paths:"; \
	   echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	   echo "  - ['in/$(call syn_top,$*).v', 'in/ref.v.boxes']"; \
	   echo "verilog_design1_top: '$(call syn_top,$*)'"; \
	   echo "verilog_design2_top: '$(call syn_top,$*)'"; \
	   echo "liberty_files: [$(subst $(syn_space),$(syn_comma) ,$(patsubst %,'%',$(SYN_STD_LIBS) $(SYN_MACRO_LIBS)))]"; \
	   echo "mode: replace"; \
	   echo "golden_x: free"; \
	   echo "coarse_cells: true"; \
	   echo "clock: ['clk']"; \
	   echo "hints: ['in/stages']"; \
	   echo "report_json: report.json"; \
	   echo "log_file: eq_log.txt"; \
	   echo "budget_wall_s: $(EQ_WALL)"; \
	 } > $(SYN_DIR)/eq_$*/job.yaml
	cd $(SYN_DIR)/eq_$* && $(EQ_BIN) --config job.yaml


include tools/gls.mk
