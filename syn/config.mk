# OpenROAD-flow-scripts settings for the engine or one of its units (DESIGN_NAME).
export DESIGN_NAME      ?= kv_eis
export DESIGN_NICKNAME  ?= $(DESIGN_NAME)
export PLATFORM         = asap7

export SDC_FILE         = $(PROJECT_DIR)/syn/constraints.sdc
export SYNTH_NETLIST_FILES ?= $(NETLIST)

MACRO_NAMES = fakeram7_64x256 fakeram7_128x64 fakeram7_256x256 fakeram7_256x32 fakeram7_2048x39 \
              fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS  = $(foreach m,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS  = $(foreach m,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

# Each corner is timed in a mode of its own (corner_modes.tcl), so that the virtual port clock
# takes the latency of that corner's tree. The flow itself reads the first corner's libraries.
export CORNER           = WC
export CORNER_MODES     = WC slow BC fast
export WC_LIB_FILES     = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES     = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export LAYER_PARASITICS_FILE = $(PROJECT_DIR)/syn/corner_modes.tcl

export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.55
# Macro pins sit on one vertical edge, about 200 of them on a 34 um register file. With
# 2 um the placer set the pin edge of one column 2.9 um from the back of the next, and the
# router left 715 violations in that channel. The horizontal halo keeps 10 um for pin escape.
export MACRO_PLACE_HALO = 10 2

# Units cut from the engine have up to 10,800 ports, more than every second track of one
# layer pair holds around a die sized by its cells. Pins take every track of two pairs.
export IO_PLACER_H      = M4 M6
export IO_PLACER_V      = M5 M7
export PLACE_PINS_ARGS  = -min_distance 1 -min_distance_in_tracks
export GDS_ALLOW_EMPTY  = fake.*
export HOLD_SLACK_MARGIN = 10

# Macro pins go midway between the tracks above them, so that the router reaches them on M4.
export POST_MACRO_PLACE_TCL = $(PROJECT_DIR)/syn/macro_pins.tcl
export POST_CTS_TCL     = $(PROJECT_DIR)/syn/hold_repair.tcl

# Slack per corner and routed-net counts for scripts/pnr_report.py.
export POST_FINAL_REPORT_TCL = $(PROJECT_DIR)/syn/final_checks.tcl
