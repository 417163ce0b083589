# =============================================================================
# config.mk : layout settings for one unit, OpenROAD flow variables
# =============================================================================

export PLATFORM          = asap7
export DESIGN_NAME      ?= asb_demap
export DESIGN_NICKNAME   = $(DESIGN_NAME)

export SDC_FILE          = $(dir $(DESIGN_CONFIG))../asb_unit.sdc
export VERILOG_FILES     = $(SYNTH_NETLIST_FILES)

# slow and fast corners
export CORNER            = WC
export CORNERS           = WC BC
export WC_LIB_FILES      = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES      = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# macros used by the RAM wrappers
export ADDITIONAL_LEFS   = $(PLATFORM_DIR)/lef/fakeram7_64x256.lef \
                           $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
                           $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS   = $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib \
                           $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
                           $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
export MACRO_PLACE_HALO  = 2 2
export GDS_ALLOW_EMPTY   = fake.*

export CORE_UTILIZATION ?= 40

# The scheduler has 16,790 pins, which need a perimeter of 806 um, so its
# core is drawn at a lower utilization than the cells alone would need.
ifeq ($(DESIGN_NAME),asb_sched)
export CORE_UTILIZATION  = 18
endif

# The block memory's layout build keeps every toggle request port, about
# 29,600 pins, for three banks of macros, so its core is drawn for the
# perimeter that the pins need.
ifeq ($(DESIGN_NAME),asb_blk_mem)
export CORE_UTILIZATION  = 25
endif

# The flip path's layout build keeps every toggle request port of one
# channel, about 29,000 pins, so its core is drawn for the perimeter that
# the pins need.
ifeq ($(DESIGN_NAME),asb_flip)
export CORE_UTILIZATION  = 25
endif

# Wide units have more ports than every second edge track holds, so pins
# may take every track.
export PLACE_PINS_ARGS  ?= -min_distance 1 -min_distance_in_tracks
export PLACE_DENSITY    ?= 0.55
export HOLD_SLACK_MARGIN ?= 10
