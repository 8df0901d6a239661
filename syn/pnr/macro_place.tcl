# =============================================================================
# macro_place.tcl
# Rows of register-file macros, pins off the M5 tracks
# =============================================================================

# The macro has some 200 pins on M4 along its left edge, next to its own M4
# supply bars. Where an M5 track runs over that pin column, the router drops
# the vias of neighbouring pins onto the same track and shorts them. Each
# macro is therefore placed unrotated with its pin column halfway between two
# M5 tracks and its pins on M4 tracks, and M5 is blocked over a strip along
# the pin column, so that every pin is reached along M4 from the channel to
# its left. The strip is kept clear of the supply stripes on M5.

set channel      10.0
set m4_offset    0.012
set m4_pitch     0.048
set m5_offset    0.012
set m5_pitch     0.048
set pin_center_x 0.012
set strip_left   0.030
set strip_right  0.500

# Supply stripes on M5 of the platform's grid from the core edge: pitch, and
# the span of one pair with room to other metal
set stripe_pitch 5.4
set stripe_low   0.15
set stripe_high  0.70

set block [ord::get_db_block]
set m5 [[ord::get_db_tech] findLayer M5]
set microns [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_left [expr {double([$core xMin]) / $microns}]
set core_bottom [expr {double([$core yMin]) / $microns}]
set core_right [expr {double([$core xMax]) / $microns}]
set core_top [expr {double([$core yMax]) / $microns}]

set macros {}
foreach instance [$block getInsts] {
  if {[[$instance getMaster] isBlock]} { lappend macros [list [$instance getName] $instance] }
}

set x [expr {$core_left + $channel}]
set y [expr {$core_bottom + 1.0}]
foreach entry [lsort -index 0 $macros] {
  set instance [lindex $entry 1]
  set master [$instance getMaster]
  set width [expr {double([$master getWidth]) / $microns}]
  set height [expr {double([$master getHeight]) / $microns}]
  if {$x + $width > $core_right - 1.0} {
    set x [expr {$core_left + $channel}]
    set y [expr {$y + $height + $channel}]
  }
  if {$y + $height > $core_top - 1.0} {
    error "macro_place.tcl: the core has no room for [$instance getName]"
  }

  # Pin column halfway between M5 tracks, pins on M4 tracks
  set track [expr {int(ceil(($x + $pin_center_x - $m5_offset - $m5_pitch / 2) / $m5_pitch))}]
  while 1 {
    set placed_x [expr {$m5_offset + $m5_pitch / 2 + $track * $m5_pitch - $pin_center_x}]
    set phase [expr {fmod($placed_x - $strip_left - $core_left, $stripe_pitch)}]
    if {$phase > $stripe_high && $phase + $strip_left + $strip_right < $stripe_pitch + $stripe_low} {
      break
    }
    incr track
  }
  set placed_y [expr {ceil(($y - $m4_offset) / $m4_pitch) * $m4_pitch}]

  $instance setOrient R0
  $instance setLocation [expr {round($placed_x * $microns)}] [expr {round($placed_y * $microns)}]
  $instance setPlacementStatus LOCKED
  odb::dbObstruction_create $block $m5 \
    [expr {round(($placed_x - $strip_left) * $microns)}] \
    [expr {round(($placed_y - 0.5) * $microns)}] \
    [expr {round(($placed_x + $strip_right) * $microns)}] \
    [expr {round(($placed_y + $height + 0.5) * $microns)}]
  puts [format "macro_place.tcl: %s at %.3f %.3f" [$instance getName] $placed_x $placed_y]

  set x [expr {$placed_x + $width + $channel}]
}
