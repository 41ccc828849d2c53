# Layout of cmb_top on ASAP7 from the synthesis netlist, at the slow and fast corners

PROJECT_HOME := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export PLATFORM        = asap7
export DESIGN_NAME     = cmb_top
export DESIGN_NICKNAME = cmb_top

# NETLIST AND CONSTRAINTS
export SYNTH_NETLIST_FILES ?= $(PROJECT_HOME)/build/pnr/synth/cmb_top.v
export SDC_FILE             = $(PROJECT_HOME)/syn/cmb_top.sdc

# SCRATCHPAD MACROS
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_256x32.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib
export GDS_ALLOW_EMPTY = fakeram.*

# CORNERS
# The fakeram models have one corner only, so both corners take the same macro timing.
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
export CORE_UTILIZATION  ?= 40
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
export MACRO_PLACE_HALO   = 4 4
export PLACE_DENSITY     ?= 0.55

# TIMING REPAIR
# Hold is repaired for the last time after global route, and detailed route took up to 39 ps of
# hold slack from the scratchpad macros' read paths, whose clock pins sit early in the tree. The
# margin covers that, and the lower utilization leaves room for the delay cells.
export SETUP_SLACK_MARGIN ?= 0
export HOLD_SLACK_MARGIN  ?= 40
export TNS_END_PERCENT     = 100

# REPORTS
# Stage metrics are left out because each walks every timed end of a million cells. The hook
# gives the figures of the final layout per corner instead, and the grid's IR drop is not
# analysed.
export SKIP_REPORT_METRICS = 1
export PWR_NETS_VOLTAGES   =
export GND_NETS_VOLTAGES   =
export POST_FINAL_REPORT_TCL = $(PROJECT_HOME)/syn/pnr/final_figures.tcl
