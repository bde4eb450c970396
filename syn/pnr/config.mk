# =============================================================================
# config.mk : layout settings of every block, ASAP7
# =============================================================================

# -----------------------------------------------------------------------------
# Block, netlist and constraints from the Makefile
# -----------------------------------------------------------------------------
export PLATFORM            = asap7
export DESIGN_NAME         = $(PNR_BLOCK)
export DESIGN_NICKNAME     = $(PNR_BLOCK)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE            = $(PNR_SDC)

# The units stay modules of their own through every stage, so that each
# routed unit can be proved against its RTL in place.
export OPENROAD_HIERARCHICAL = 1

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# RAM macros
# -----------------------------------------------------------------------------
export ADDITIONAL_LEFS  = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------
# At 45 % the router left M4 spacing faults against the power straps beside
# one RAM macro, so the core is sized for 40 %.
export CORE_UTILIZATION  ?= 40
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
export PLACE_DENSITY     ?= 0.60

# -----------------------------------------------------------------------------
# Timing repair
# -----------------------------------------------------------------------------
# Hold is repaired on estimated wires, and the extracted wires of two routed
# layouts left ends 0.6 and 1.4 ps short at BC, one of them at a RAM data pin
# with its 50 ps hold time. Repair aims 5 ps past zero to cover that.
export HOLD_SLACK_MARGIN = 5

# -----------------------------------------------------------------------------
# Hooks
# -----------------------------------------------------------------------------
# The reset input fans out to every register and has no buffer tree until
# repair_design builds one at resize. Its paths are left out of the timing
# that steers floorplan repair and global placement, and are timed again
# from resize on.
PNR_SCRIPTS               := $(dir $(lastword $(MAKEFILE_LIST)))
export PDN_TCL               = $(PNR_SCRIPTS)grid.tcl
export PRE_FLOORPLAN_TCL     = $(PNR_SCRIPTS)pre_floorplan.tcl
export POST_FLOORPLAN_TCL    = $(PNR_SCRIPTS)post_floorplan.tcl
export PRE_GLOBAL_PLACE_TCL  = $(PNR_SCRIPTS)data_paths_only.tcl
export POST_MACRO_PLACE_TCL  = $(PNR_SCRIPTS)macro_snap.tcl
export POST_PDN_TCL          = $(PNR_SCRIPTS)grid_vias.tcl
export PRE_CTS_TCL           = $(PNR_SCRIPTS)clock_roots.tcl
export PRE_FINAL_REPORT_TCL  = $(PNR_SCRIPTS)final_netlist.tcl
export POST_FINAL_REPORT_TCL = $(PNR_SCRIPTS)final_report.tcl
