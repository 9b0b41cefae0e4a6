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

# floorplan and placement
export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# timing repair
export POST_CTS_TCL = $(dir $(DESIGN_CONFIG))post_cts.tcl
