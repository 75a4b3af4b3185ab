# Layout of one block of Onehunga-IMC in the OpenROAD flow, ASAP7

# The caller names the block, its netlist, its macros and its build folder
export PLATFORM = asap7
export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_RUN)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_SDC)

# RAM macros used by the block, timed by their own libraries at every corner
PNR_MACRO_DIR = $(PLATFORM_DIR)
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = $(or $(PNR_HALO),2 2)

# Macro pins halfway between the tracks of the layer above, so the router
# reaches them from beside and not through one column of vias
export POST_MACRO_PLACE_TCL = $(dir $(DESIGN_CONFIG))macro_tracks.tcl

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Slack of each corner in the final metrics, for the layout check
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))corner_slack.tcl

# Floorplan and placement
export CORE_UTILIZATION ?= $(or $(PNR_UTILIZATION),45)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# Units have wide buses at their ports, so pins take every track
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Hold margin at the fast corner
export HOLD_SLACK_MARGIN ?= 10
export SETUP_SLACK_MARGIN ?= 0
