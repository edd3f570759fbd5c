# The RAM macros' edge pins are 24 nm wide on M4 and lie 24 nm from the macros' own M4 supply
# straps. Where an M5 track crosses a pin, the router drops its via there and the via's pad
# reaches a strap, so each macro is moved by under one M5 pitch until the nearest M5 track runs
# 20 nm outside its pin edge.
set pin_track_gap 0.020

# A route that comes to a pin over the macro still takes the next M5 track inside the edge, so
# vias are kept out of the strip between the pins and the macro's M4 obstruction. The keepout
# starts one cut spacing (34 nm) from the via beside the edge.
set via_keepout_start 0.026
set via_keepout_end 0.100

set block [ord::get_db_block]
set tech [[ord::get_db] getTech]
set dbu [$block getDbUnitsPerMicron]
set gap [expr {round($pin_track_gap * $dbu)}]
set keepout_start [expr {round($via_keepout_start * $dbu)}]
set keepout_end [expr {round($via_keepout_end * $dbu)}]
set v4 [$tech findLayer V4]

# M5 track grid
set m5_grid [$block findTrackGrid [$tech findLayer M5]]
set m5_origin [lindex [$m5_grid getGridPatternX 0] 0]
set m5_pitch [lindex [$m5_grid getGridPatternX 0] 2]

# M4 track grid
set m4_grid [$block findTrackGrid [$tech findLayer M4]]
set m4_origin [lindex [$m4_grid getGridPatternY 0] 0]
set m4_pitch [lindex [$m4_grid getGridPatternY 0] 2]

proc snap {value origin pitch} {
  return [expr {$origin + round(double($value - $origin) / $pitch) * $pitch}]
}

proc signal_pin_center {master} {
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] eq "SIGNAL"} {
      set box [lindex [[lindex [$mterm getMPins] 0] getGeometry] 0]
      return [expr {([$box yMin] + [$box yMax]) / 2}]
    }
  }
  error "[$master getName] has no signal pin"
}

set core [$block getCoreArea]
set moved {}

# SNAP EACH MACRO
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  set orient [$inst getOrient]
  set box [$inst getBBox]
  set width [$master getWidth]
  set height [$master getHeight]

  # Pin edge on the left (R0, MX) or on the right (MY, R180)
  switch -- $orient {
    R0 - MX {
      set track [snap [expr {[$box xMin] - $gap}] $m5_origin $m5_pitch]
      set x [expr {$track + $gap}]
    }
    MY - R180 {
      set track [snap [expr {[$box xMax] + $gap}] $m5_origin $m5_pitch]
      set x [expr {$track - $gap - $width}]
    }
    default {
      error "macro [$inst getName] is turned $orient, which puts its M4 pins on a horizontal edge"
    }
  }

  # Pin centers on M4 tracks, counted from the bottom (R0, MY) or the top (MX, R180)
  set pin_center [signal_pin_center $master]
  if {$orient eq "R0" || $orient eq "MY"} {
    set y [expr {[snap [expr {[$box yMin] + $pin_center}] $m4_origin $m4_pitch] - $pin_center}]
  } else {
    set y [expr {[snap [expr {[$box yMax] - $pin_center}] $m4_origin $m4_pitch] + $pin_center
                 - $height}]
  }

  # A macro at the core's edge moves in by one pitch instead
  if {$x < [$core xMin]} {
    incr x $m5_pitch
  } elseif {$x + $width > [$core xMax]} {
    incr x -$m5_pitch
  }
  if {$y < [$core yMin]} {
    incr y $m4_pitch
  } elseif {$y + $height > [$core yMax]} {
    incr y -$m4_pitch
  }

  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  $inst setLocation $x $y
  $inst setPlacementStatus $status
  lappend moved $inst

  # Via keepout over the pin strip
  if {$orient eq "R0" || $orient eq "MX"} {
    set keepout_x1 [expr {$x + $keepout_start}]
    set keepout_x2 [expr {$x + $keepout_end}]
  } else {
    set keepout_x1 [expr {$x + $width - $keepout_end}]
    set keepout_x2 [expr {$x + $width - $keepout_start}]
  }
  odb::dbObstruction_create $block $v4 $keepout_x1 $y $keepout_x2 [expr {$y + $height}]
}

# The moves are far smaller than the halos, but an overlap would be a placement fault
foreach inst $moved {
  set box [$inst getBBox]
  foreach other $moved {
    if {$other eq $inst} {
      continue
    }
    set other_box [$other getBBox]
    if {[$box xMin] < [$other_box xMax] && [$other_box xMin] < [$box xMax]
        && [$box yMin] < [$other_box yMax] && [$other_box yMin] < [$box yMax]} {
      error "macros [$inst getName] and [$other getName] overlap after the move to the tracks"
    }
  }
}
puts "Moved [llength $moved] macros onto the M4 and M5 tracks of their pins"
