# Memory macros stand in two columns against the left and right core edges,
# with their pin edges turned towards the middle of the core. The macro placer
# set pairs of them pin edge to pin edge a few um apart, where the router could
# not reach every M4 pin. Hard blocks are left to the macro placer.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set gap [expr {round($::env(MACRO_COLUMN_GAP) * $dbu)}]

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
    if {$side eq "left"} {
      set x [$core xMin]
      set orientation MY
    } else {
      set x [expr {[$core xMax] - [$master getWidth]}]
      set orientation R0
    }
    place_macro -macro_name [$inst getName] -location [list [expr {double($x) / $dbu}] [expr {double($y) / $dbu}]] \
      -orientation $orientation

    set y [expr {$y + [$master getHeight] + $gap}]
  }
}
