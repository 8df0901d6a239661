# =============================================================================
# config.mk
# Flat layout of the e2c4 build on ASAP7
# =============================================================================

# The pnr target gives the netlist of the layout synthesis and the folder of
# these settings (LAYOUT_NETLIST, LAYOUT_SETTINGS)
export PLATFORM        = asap7
export DESIGN_NAME     = $(or $(LAYOUT_TOP),jk_cabac)
export DESIGN_NICKNAME = $(or $(LAYOUT_NAME),e2c4)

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
# Register-file macros
# -----------------------------------------------------------------------------
# The macro placer's places left shorts at the macros' pins, so the project's
# own script places them
export ADDITIONAL_LEFS     = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS     = $(LIB_DIR)/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY     = fake.*
export MACRO_PLACEMENT_TCL = $(LAYOUT_SETTINGS)/macro_place.tcl

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------
export CORE_UTILIZATION = 40
export CORE_MARGIN      = 2
export PLACE_DENSITY    = 0.55

# -----------------------------------------------------------------------------
# Timing repair
# -----------------------------------------------------------------------------
export TNS_END_PERCENT   = 100
export HOLD_SLACK_MARGIN = 10

# Figures read by the check of the layout
export POST_FINAL_REPORT_TCL = $(LAYOUT_SETTINGS)/summary.tcl

# No static IR-drop analysis of the supply nets in the final report, because
# no figure of the layout check depends on it
export PWR_NETS_VOLTAGES =
export GND_NETS_VOLTAGES =
