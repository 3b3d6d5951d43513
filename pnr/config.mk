# Layout of one top, or of one unit laid out alone, on ASAP7 for the stock flow

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_UNIT)
export DESIGN_NICKNAME = $(PNR_BUILD)_$(PNR_UNIT)

# The netlist comes from synthesis, and the flow starts from it
export VERILOG_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_HOME)/syn/cal.sdc
export CAL_LAYOUT = 1

# Two corners: slow (SS, 0.63 V, 100 C) for setup and fast (FF, 0.77 V, 25 C) for hold
export CORNER = WC
export CORNERS = WC BC
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram_256x128.lef $(PLATFORM_DIR)/lef/fakeram_256x64.lef \
  $(PLATFORM_DIR)/lef/fakeram7_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram_256x128.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeram_256x64.lib $(PLATFORM_DIR)/lib/NLDM/fakeram7_128x64.lib
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*

# Floorplan. pnr/utilization.py lowers the utilization of a unit whose ports need a longer die edge.
export CORE_UTILIZATION = $(or $(PNR_UTILIZATION),40)
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY = 0.55
export MACRO_PLACE_HALO = 5 5

# A unit laid out alone can have a few thousand ports, which fit the die edge only with a pin on
# every track
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Repair aims a little past zero at both corners, so the routed netlist keeps its slack
export SETUP_SLACK_MARGIN = 20
export HOLD_SLACK_MARGIN = 20
export TNS_END_PERCENT = 100

# Per-corner slack and the failing paths, after the final extraction
export POST_FINAL_REPORT_TCL = $(PNR_HOME)/pnr/final_checks.tcl
