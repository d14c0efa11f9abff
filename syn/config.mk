# Layout of one run (LAYOUT_RUN) of the synthesized netlist LAYOUT_NETLIST,
# whose top module is LAYOUT_TOP. The pnr target of the top Makefile sets all
# three.
export PLATFORM = asap7

export DESIGN_NAME = $(LAYOUT_TOP)
export DESIGN_NICKNAME = $(LAYOUT_RUN)
export SYNTH_NETLIST_FILES = $(LAYOUT_NETLIST)
export SDC_FILE = $(dir $(DESIGN_CONFIG))layout.sdc

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# SRAM macros of the bank arrays
# The macros have one Liberty view, which serves both corners.
RAM_MACROS = fakeram_256x128 fakeram7_256x32
export ADDITIONAL_LEFS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# timing repair
# Hold is repaired to 10 ps above zero, because a repair to zero left the
# reduced top 0.26 ps short at the fast corner after routing.
export HOLD_SLACK_MARGIN = 10

# floorplan and placement
export CORE_UTILIZATION = 30
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.55

# pins
# The route table unit has some 7,800 ports, more than one layer each way
# holds on its edges.
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7

# per-corner figures at the end of the flow
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))layout_report.tcl
