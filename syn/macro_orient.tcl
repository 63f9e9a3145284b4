# The RAM macros' M4 pins sit on the track grid, and in R0 and MY so do their
# M4 power straps. Mirrored about the x axis, the straps land half a track off
# that grid, so every macro is turned back upright and its lower edge is put on
# the M4 pitch.
set block [ord::get_db_block]
set pitch [expr {round(0.048 * [$block getDbUnitsPerMicron])}]
set upright {R0 R0 MX R0 R180 MY MY MY}
set turned 0

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set orient [$inst getOrient]
  if {![dict exists $upright $orient]} {
    error "macro [$inst getName] has orientation $orient"
  }
  set box [$inst getBBox]
  set x [$box xMin]
  set y [expr {([$box yMin] / $pitch) * $pitch}]
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  $inst setOrient [dict get $upright $orient]
  $inst setLocation $x $y
  $inst setPlacementStatus $status
  if {$orient ne [$inst getOrient]} {
    incr turned
  }
}
puts "Macros turned upright: $turned"
