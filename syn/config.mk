# Cartmel-HA layout of one unit on ASAP7

# Unit and netlist come from the Makefile's pnr target
export PLATFORM = asap7
export DESIGN_NAME ?= cha_tracker
export DESIGN_NICKNAME = $(DESIGN_NAME)
export SYNTH_NETLIST_FILES ?= $(PNR_NETLIST)
export SDC_FILE = $(PNR_SYN_DIR)/cha_top.sdc

# Timing corners, each with the register-file macros' own Liberty
export CORNER = WC
export CORNERS = WC BC
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The macros have no layout of their own in the kit
export GDS_ALLOW_EMPTY = fake.*

# Floorplan and placement, with room for the hold buffers of the input paths
export CORE_UTILIZATION ?= 30
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2
export MACRO_PLACEMENT_TCL = $(PNR_SYN_DIR)/macro_place.tcl
export TNS_END_PERCENT = 100

# Units carry wide buses, so their pins take every track of the edge
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Timing ignores resets until placement has buffered them
export PRE_FLOORPLAN_TCL = $(PNR_SYN_DIR)/data_pins_only.tcl
export PRE_GLOBAL_PLACE_TCL = $(PNR_SYN_DIR)/data_pins_only.tcl

# Hold repair keeps a 10 ps margin for the change from global to detailed routes,
# after which hold is not repaired again
export HOLD_SLACK_MARGIN = 10

# The snoop filter's 36 macros stand in columns, each behind a channel sized from
# its pin count, on a floorplan sized from the macros and the cells
ifeq ($(DESIGN_NAME),cha_snoop_filter)
export PRE_FLOORPLAN_TCL = $(PNR_SYN_DIR)/floorplan_columns.tcl
export MACRO_PLACEMENT_TCL = $(PNR_SYN_DIR)/place_columns.tcl
endif

# Per-corner slack and routing figures for the sign-off check
export POST_FINAL_REPORT_TCL = $(PNR_SYN_DIR)/signoff_report.tcl
