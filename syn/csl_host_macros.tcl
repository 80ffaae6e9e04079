# Register file pins between two columns of the access grid

# The M4 power straps of fakeregfile_128x64 stop 0.024 um from its pin column.
# Where a column of the M3 and M4 access grid (0.009 um + k x 0.036 um) falls
# inside a pin, the router drops a via there and the via's M4 landing comes
# too close to the strap. We move each of these macros by less than half a
# grid pitch, so that its pins lie between two grid columns.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set grid_offset [expr {round(0.009 * $dbu)}]
set grid_pitch [expr {round(0.036 * $dbu)}]
set pin_width [expr {round(0.024 * $dbu)}]
set pin_target [expr {round(0.006 * $dbu)}]

foreach inst [$block getInsts] {
  if {[[$inst getMaster] getName] ne "fakeregfile_128x64"} {
    continue
  }

  # The pins are on the left edge as drawn, and on the right once mirrored
  set box [$inst getBBox]
  if {[$inst getOrient] in {R0 MX}} {
    set pin_low [$box xMin]
  } else {
    set pin_low [expr {[$box xMax] - $pin_width}]
  }

  set shift [expr {$pin_target - ($pin_low - $grid_offset) % $grid_pitch}]
  if {2 * $shift > $grid_pitch} {
    set shift [expr {$shift - $grid_pitch}]
  } elseif {2 * $shift <= -$grid_pitch} {
    set shift [expr {$shift + $grid_pitch}]
  }
  # The macro placer leaves them locked
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  lassign [$inst getLocation] x y
  $inst setLocation [expr {$x + $shift}] $y
  $inst setPlacementStatus $status
  puts "[$inst getName] moved by [expr {double($shift) / $dbu}] um"
}
