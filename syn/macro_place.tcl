# Memory macros stand in two columns against the left and right core edges,
# with their pin edges turned towards the middle of the core. The macro placer
# set pairs of them pin edge to pin edge a few um apart, where the router could
# not reach every M4 pin. Hard blocks are placed by hard_block_place.tcl.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set gap [expr {round($::env(MACRO_COLUMN_GAP) * $dbu)}]

# M5 tracks, from which the router drops onto the M4 pins
set m5_tracks [[$block findTrackGrid [[$block getTech] findLayer M5]] getGridX]
set track_origin [lindex $m5_tracks 0]
set track_pitch [expr {[lindex $m5_tracks 1] - $track_origin}]
set track_shift [expr {$track_pitch / 3}]

set memories {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock] && [string match fake* [$master getName]]} {
    lappend memories $inst
  }
}
set memories [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} $memories]

# every signal pin must be on the left edge of the unturned macro
foreach inst $memories {
  set master [$inst getMaster]
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] in {POWER GROUND}} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        if {[$box xMin] != 0} {
          error "macro_place: pin [$mterm getName] of [$master getName] is not on the left edge"
        }
      }
    }
  }
}

# first half on the left, turned so that its pins face right
set count [llength $memories]
set half [expr {($count + 1) / 2}]
set columns [list [lrange $memories 0 [expr {$half - 1}]] [lrange $memories $half end]]

foreach column $columns side {left right} {
  if {[llength $column] == 0} {
    continue
  }
  set height [expr {-$gap}]
  foreach inst $column {
    set height [expr {$height + [[$inst getMaster] getHeight] + $gap}]
  }
  if {$height > [$core dy]} {
    error "macro_place: the $side column is [expr {$height / $dbu}] um tall, the core [expr {[$core dy] / $dbu}] um"
  }

  set y [expr {[$core yMin] + ([$core dy] - $height) / 2}]
  foreach inst $column {
    set master [$inst getMaster]
    # The pin edge is placed a third of a pitch inside an M5 track. With a
    # track at the pin edge itself, the router's M4 under the via reached to
    # within spacing of the macro's power stripes on every pin.
    set width [$master getWidth]
    if {$side eq "left"} {
      set edge [expr {[$core xMin] + $width}]
      set steps [expr {($edge - $track_origin + $track_shift + $track_pitch - 1) / $track_pitch}]
      set x [expr {$track_origin - $track_shift + $steps * $track_pitch - $width}]
      set orientation MY
    } else {
      set edge [expr {[$core xMax] - $width}]
      set steps [expr {($edge - $track_origin - $track_shift) / $track_pitch}]
      set x [expr {$track_origin + $track_shift + $steps * $track_pitch}]
      set orientation R0
    }
    place_macro -macro_name [$inst getName] -location [list [expr {double($x) / $dbu}] [expr {double($y) / $dbu}]] \
      -orientation $orientation

    set y [expr {$y + [$master getHeight] + $gap}]
  }
}

source [file join [file dirname [info script]] hard_block_place.tcl]
