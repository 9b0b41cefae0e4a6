# Layout of one Randers-IQ block on ASAP7, named by DESIGN_NAME
export PLATFORM = asap7
export DESIGN_NAME ?= rq_iqsel
export DESIGN_NICKNAME = $(DESIGN_NAME)
export SDC_FILE = $(dir $(DESIGN_CONFIG))rq_top.sdc

# The netlist comes from the project's own synthesis run (SYNTH_NETLIST_FILES).
export VERILOG_FILES =

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros of the fetch front end
FE_MACRO_BLOCKS = rq_fe rq_fe_tage rq_fe_btb
FE_MACROS = fakeram_512x8 fakeram_256x64
ifneq ($(filter $(DESIGN_NAME),$(FE_MACRO_BLOCKS)),)
export ADDITIONAL_LEFS = $(foreach macro,$(FE_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(FE_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
endif

# The front end's predictor has 1,837 pin bits on a die sized for about 530
# um2 of cells. Pins therefore take every track of the edge, not every second.
ifneq ($(filter rq_fe_%,$(DESIGN_NAME)),)
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif

# floorplan and placement
export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# timing repair
export POST_CTS_TCL = $(dir $(DESIGN_CONFIG))post_cts.tcl
