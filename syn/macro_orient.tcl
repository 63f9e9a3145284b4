# The RAM macros are drawn for R0 with their lower edge on the M4 pitch. When
# the placer mirrors one about the x axis, it keeps the pins on the M4 tracks
# but moves the M4 power straps half a track against them. Every macro is
# therefore turned back upright (MX to R0, R180 to MY).
set block [ord::get_db_block]
set upright {R0 R0 MX R0 R180 MY MY MY}

# The signal pins sit on M4 at one vertical edge, 24 nm wide, and the M4
# power rails of the macro begin 24 nm inside them. A via set on a pin reaches
# to 13 nm from a rail, where wide M4 needs 72 nm, and under an M5 track the
# router sets one on every pin that it can. Each macro is therefore moved by
# less than half a track until its pins lie on an M4 track and halfway between
# two M5 tracks, so that the via is set on the track outside the macro.
proc nearest_track {layer direction value {fraction 0.0}} {
  set grid [[ord::get_db_block] findTrackGrid [[ord::get_db_tech] findLayer $layer]]
  set coordinates [expr {$direction eq "x" ? [$grid getGridX] : [$grid getGridY]}]
  set step [expr {[lindex $coordinates 1] - [lindex $coordinates 0]}]
  set origin [expr {[lindex $coordinates 0] + round($fraction * $step)}]
  return [expr {$origin + round(double($value - $origin) / $step) * $step}]
}

proc signal_pin_box {inst} {
  foreach iterm [$inst getITerms] {
    set mterm [$iterm getMTerm]
    if {[$mterm getSigType] ne "SIGNAL"} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach shape [$mpin getGeometry] {
        if {[[$shape getTechLayer] getName] eq "M4"} {
          return [$iterm getBBox]
        }
      }
    }
  }
  return ""
}

set turned 0
set moved 0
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
  set y [$box yMin]
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  $inst setOrient [dict get $upright $orient]
  $inst setLocation $x $y
  if {$orient ne [$inst getOrient]} {
    incr turned
  }

  set pin [signal_pin_box $inst]
  if {$pin eq ""} {
    error "macro [$inst getName] has no signal pin on M4"
  }
  set center_x [expr {([$pin xMin] + [$pin xMax]) / 2}]
  set center_y [expr {([$pin yMin] + [$pin yMax]) / 2}]
  set dx [expr {[nearest_track M5 x $center_x 0.5] - $center_x}]
  set dy [expr {[nearest_track M4 y $center_y] - $center_y}]
  $inst setLocation [expr {$x + $dx}] [expr {$y + $dy}]
  $inst setPlacementStatus $status
  if {$dx != 0 || $dy != 0} {
    incr moved
  }
  puts [format "Macro %s %s at (%.3f, %.3f), pins moved by (%d, %d) dbu" [$inst getName] [$inst getOrient] \
    [expr {($x + $dx) / double([$block getDbUnitsPerMicron])}] \
    [expr {($y + $dy) / double([$block getDbUnitsPerMicron])}] $dx $dy]
}
puts "Macros turned upright: $turned, moved onto the tracks: $moved"
