# =============================================================================
# summary.tcl
# Final-report hook that writes the figures of the layout
# =============================================================================

# Routed netlist with every cell, fill and taps included
write_verilog $::env(RESULTS_DIR)/6_final_all.v

set block [ord::get_db_block]
set microns [$block getDbUnitsPerMicron]
set summary [open $::env(REPORTS_DIR)/layout_summary.txt w]

# -----------------------------------------------------------------------------
# Cells, area and macros
# -----------------------------------------------------------------------------
# Fill, tap and other physical-only cells are not counted
set physical_only [find_physical_only_masters]
set cells 0
set cell_area 0.0
set macros [dict create]
foreach instance [$block getInsts] {
  set master [$instance getMaster]
  set name [$master getName]
  if {[$master isBlock]} {
    dict incr macros $name
    continue
  }
  if {[lsearch -exact $physical_only $name] >= 0} { continue }
  incr cells
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight]}]
}
puts $summary "cells $cells"
puts $summary [format "area %.1f" [expr {$cell_area / $microns / $microns}]]
dict for {name count} $macros {
  puts $summary "macro $name $count"
}
set die [$block getDieArea]
puts $summary [format "die %.2f %.2f" [expr {double([$die dx]) / $microns}] \
  [expr {double([$die dy]) / $microns}]]

# -----------------------------------------------------------------------------
# Worst slack at each corner
# -----------------------------------------------------------------------------
foreach corner $::env(CORNERS) {
  puts $summary [format "setup %s %.1f" $corner [worst_slack -max -corner $corner]]
  puts $summary [format "hold %s %.1f" $corner [worst_slack -min -corner $corner]]
}

# Worst setup paths at each corner, one for each of the worst end points,
# those from registers and those from the reset apart
set path_starts [dict create registers [all_registers] reset [get_ports rst_n]]
foreach corner $::env(CORNERS) {
  dict for {kind starts} $path_starts {
    set paths_report $::env(REPORTS_DIR)/layout_paths_${kind}_$corner.txt
    if {[catch {
      sta::redirect_file_begin $paths_report
      report_checks -path_delay max -corner $corner -from $starts -group_path_count 40 \
        -endpoint_path_count 1 -digits 1
      sta::redirect_file_end
    } message]} {
      catch {sta::redirect_file_end}
      set handle [open $paths_report w]
      puts $handle "no path report: $message"
      close $handle
    }
  }
}

# -----------------------------------------------------------------------------
# Routing
# -----------------------------------------------------------------------------
# A signal net with two pins or more counts as routed when it has wires
set signal_nets 0
set routed_nets 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} { continue }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} { continue }
  incr signal_nets
  set wire [$net getWire]
  if {$wire ne "" && $wire ne "NULL"} { incr routed_nets }
}
puts $summary "nets $signal_nets routed $routed_nets"

# Design rules of the routed layout, checked again after fill
set drc_report $::env(REPORTS_DIR)/layout_drc.rpt
file delete -force $drc_report
drt::check_drc -output_file $drc_report
puts $summary "drc_report $drc_report"

# -----------------------------------------------------------------------------
# Ports
# -----------------------------------------------------------------------------
foreach bterm [$block getBTerms] {
  set type [[$bterm getNet] getSigType]
  if {$type in {POWER GROUND}} { continue }
  puts $summary "port [$bterm getName] [string tolower [$bterm getIoType]] [string tolower $type]"
}

close $summary
