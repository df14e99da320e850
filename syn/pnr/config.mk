# =============================================================================
# config.mk : layout settings of the top and its units
# =============================================================================
# The same file lays out the top or one unit, chosen by DESIGN_NAME. The
# netlist comes from synthesis at the layout size, written beforehand to
# $(PNR_DIR)/<design>/synth/<design>.v.

PNR_ROOT          := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))../..)
PNR_DIR           ?= $(PNR_ROOT)/build/pnr

export PLATFORM            = asap7
export DESIGN_NAME        ?= usk_top
export DESIGN_NICKNAME    ?= $(DESIGN_NAME)

export SDC_FILE            = $(PNR_ROOT)/syn/usk_top.sdc
export SYNTH_NETLIST_FILES = $(PNR_DIR)/$(DESIGN_NAME)/synth/$(DESIGN_NAME).v
export VERILOG_FILES       = $(SYNTH_NETLIST_FILES)

# =============================================================================
# Corners
# =============================================================================
# The macros have a single Liberty view, so it serves at both corners. The
# flow reads the slow libraries alone, and modes.tcl adds the fast corner as a
# timing mode of its own after each step has loaded the design.
export CORNER              = WC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# =============================================================================
# Memory macros
# =============================================================================
PNR_MACROS        = fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 \
                    fakeram7_128x64 fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 \
                    fakeram7_2048x39 fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64

export ADDITIONAL_LEFS     = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS     = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY     = fake.*
export MACRO_PLACE_HALO    = 2 2

# =============================================================================
# Floorplan and placement
# =============================================================================
export CORE_UTILIZATION   ?= 50
export CORE_ASPECT_RATIO   = 1
export CORE_MARGIN         = 2
export PLACE_DENSITY_LB_ADDON ?= 0.10

# Hold is repaired to 10 ps, because the extracted wires of the sign-off can
# take a few ps from paths that the repair left just met.
export HOLD_SLACK_MARGIN  ?= 10

# The units pass whole records across their ports, thousands of pins on a
# small die, so pins may take every track.
export PLACE_PINS_ARGS     = -min_distance 1 -min_distance_in_tracks

# Units dense in memories leave more room between the macros.
ifneq ($(filter usk_top usk_label_core_syn usk_equiv_table usk_labeler usk_feature_store,$(DESIGN_NAME)),)
export CORE_UTILIZATION    = 35
endif

# At 50% the relabel engine's macros leave an M2 channel that the power grid
# cannot fill, and at 55% setup and hold fail.
ifeq ($(DESIGN_NAME),usk_relabel)
export CORE_UTILIZATION    = 45
endif

# The label image is mostly macro area, so a low utilization gives a die
# whose port-to-port wires alone miss the clock.
ifeq ($(DESIGN_NAME),usk_label_image)
export CORE_UTILIZATION    = 60
endif
