# =============================================================================
# reset_delays.tcl
# Placement hook that times the reset input
# =============================================================================

set ::reset_delays_only 1
source [file join [file dirname [file normalize [info script]]] constraints.sdc]
unset ::reset_delays_only
