# =============================================================================
# config.mk
# Layout settings of the pnr build on the ASAP7 platform
# =============================================================================

# The unit, its netlist from synthesis and the folder of these settings are
# given by the pnr target: LAYOUT_TOP, LAYOUT_NAME, LAYOUT_NETLIST and
# LAYOUT_SETTINGS.

export PLATFORM        = asap7
export DESIGN_NAME     = $(LAYOUT_TOP)
export DESIGN_NICKNAME = $(LAYOUT_NAME)

# Netlist from the project's synthesis, not the flow's own
export VERILOG_FILES       = $(LAYOUT_NETLIST)
export SYNTH_NETLIST_FILES = $(LAYOUT_NETLIST)
export SDC_FILE            = $(LAYOUT_SETTINGS)/constraints.sdc

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------
# Slow (WC, 0.63 V, 100 C) and fast (BC, 0.77 V, 25 C), regular threshold
# voltage. The register-file macro has one typical model, read at both.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(LIB_DIR)/fakeregfile_128x64.lib
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(LIB_DIR)/fakeregfile_128x64.lib

# -----------------------------------------------------------------------------
# Register-file macro of jk_ram_1r1w
# -----------------------------------------------------------------------------
export ADDITIONAL_LEFS  = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS  = $(LIB_DIR)/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACEMENT_TCL = $(LAYOUT_SETTINGS)/macro_place.tcl

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------
# Each macro has some 200 pins on one edge, so units with macros are laid out
# at a lower utilization (LAYOUT_UTILIZATION) to leave channels for them
export CORE_UTILIZATION = $(or $(LAYOUT_UTILIZATION),45)
export CORE_MARGIN      = 2
export PLACE_DENSITY    = 0.60

# The reset is timed from the placement step on, once its net is buffered
export PRE_RESIZE_TCL       = $(LAYOUT_SETTINGS)/reset_delays.tcl
export PRE_DETAIL_PLACE_TCL = $(LAYOUT_SETTINGS)/reset_delays.tcl
export PRE_CTS_TCL          = $(LAYOUT_SETTINGS)/reset_delays.tcl

# -----------------------------------------------------------------------------
# Timing repair
# -----------------------------------------------------------------------------
export TNS_END_PERCENT   = 100
export HOLD_SLACK_MARGIN = 10

# Figures read by the check of the layout
export POST_FINAL_REPORT_TCL = $(LAYOUT_SETTINGS)/summary.tcl
