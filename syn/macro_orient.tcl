# The RAM macros are drawn for R0 with their lower edge on the M4 pitch. When
# the placer mirrors one about the x axis, it keeps the pins on the M4 tracks
# but moves the M4 power straps half a track against them. Every macro is
# therefore turned back upright (MX to R0, R180 to MY) on the M4 pitch.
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
