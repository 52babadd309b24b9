# Layout of one unit of Skomer-HTM on ASAP7, read by the flow's Makefile.
# The caller sets PNR_UNIT and PNR_NETLIST (the synthesized netlist).

PNR_CONFIG_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_UNIT)
export DESIGN_NICKNAME = $(PNR_UNIT)
export VERILOG_FILES = $(PNR_NETLIST)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_CONFIG_DIR)skh_unit.sdc

# Slow and fast corners, both timed at every stage
export CORNERS = WC BC
export CORNER = WC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros of the L2 TLB banks and the write sets
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_64x256.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Floorplan and placement. The units have wide ports, so pins may take every
# track of their layers.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# Hold repair at the fast corner needs a little margin, because the router
# adds delay that placement did not see.
export HOLD_SLACK_MARGIN ?= 10
export SETUP_SLACK_MARGIN ?= 0

# Per-corner timing, routing and cell figures after the final report
export POST_FINAL_REPORT_TCL = $(PNR_CONFIG_DIR)signoff.tcl
