# Hard blocks are set in a grid of HARD_BLOCK_ROWS rows between the memory
# columns, with equal channels between them and towards the core edges. The
# macro placer had packed the eight erh_siso blocks of erh_iter so closely
# that global routing ran out of tracks in the channels between them.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set min_channel [expr {round($::env(HARD_BLOCK_CHANNEL) * $dbu)}]
set rows $::env(HARD_BLOCK_ROWS)

set hard_blocks {}
set memory_width 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  if {[string match fake* [$master getName]]} {
    set memory_width [expr {max($memory_width, [$master getWidth])}]
  } else {
    lappend hard_blocks $inst
  }
}

if {[llength $hard_blocks] == 0} {
  return
}

# lane order, by the index in the instance name
proc hard_block_index {inst} {
  if {[regexp {\[(\d+)\\?\]} [$inst getName] -> index]} {
    return $index
  }
  return 0
}
set hard_blocks [lsort -command {apply {{a b} {
  expr {[hard_block_index $a] - [hard_block_index $b]}
}}} $hard_blocks]

set master [[lindex $hard_blocks 0] getMaster]
set width [$master getWidth]
set height [$master getHeight]
foreach inst $hard_blocks {
  if {[[$inst getMaster] getWidth] != $width || [[$inst getMaster] getHeight] != $height} {
    error "hard_block_place: [$inst getName] differs in size from the other hard blocks"
  }
}

set count [llength $hard_blocks]
set columns [expr {($count + $rows - 1) / $rows}]

# region between the memory columns and the strips in front of their pins
set memory_strip [expr {$memory_width > 0 ? $memory_width + round($::env(MACRO_ROWS_HALO_X) * $dbu) : 0}]
set region_x0 [expr {[$core xMin] + $memory_strip}]
set region_x1 [expr {[$core xMax] - $memory_strip}]
set gap_x [expr {(($region_x1 - $region_x0) - $columns * $width) / ($columns + 1)}]
set gap_y [expr {([$core dy] - $rows * $height) / ($rows + 1)}]
if {$gap_x < $min_channel || $gap_y < $min_channel} {
  error "hard_block_place: channels of [expr {$gap_x / $dbu}] by [expr {$gap_y / $dbu}] um, at least $::env(HARD_BLOCK_CHANNEL) um needed"
}

# Pins of a block sit on its own M4 and M5 tracks, so its origin is put on a
# multiple of the track pitch to meet the tracks of the parent, and on whole
# pairs of rows and whole sites to keep the rows and the rails aligned.
proc hard_block_gcd {a b} {
  while {$b != 0} {
    lassign [list $b [expr {$a % $b}]] a b
  }
  return $a
}
proc hard_block_lcm {a b} {
  return [expr {$a / [hard_block_gcd $a $b] * $b}]
}
set tech [$block getTech]
set m4_tracks [[$block findTrackGrid [$tech findLayer M4]] getGridY]
set m5_tracks [[$block findTrackGrid [$tech findLayer M5]] getGridX]
set site [[lindex [$block getRows] 0] getSite]
set step_x [hard_block_lcm [expr {[lindex $m5_tracks 1] - [lindex $m5_tracks 0]}] [$site getWidth]]
set step_y [hard_block_lcm [expr {[lindex $m4_tracks 1] - [lindex $m4_tracks 0]}] [expr {2 * [$site getHeight]}]]

# Rows run in a serpentine, so that lanes i and i + 1 are always neighbours.
for {set index 0} {$index < $count} {incr index} {
  set inst [lindex $hard_blocks $index]
  set row [expr {$index / $columns}]
  set column [expr {$index % $columns}]
  if {$row % 2 == 1} {
    set column [expr {$columns - 1 - $column}]
  }
  set x [expr {$region_x0 + $gap_x + $column * ($width + $gap_x)}]
  set y [expr {[$core yMax] - ($row + 1) * ($height + $gap_y)}]
  set x [expr {($x / $step_x) * $step_x}]
  set y [expr {($y / $step_y) * $step_y}]
  place_macro -macro_name [$inst getName] -location [list [expr {double($x) / $dbu}] [expr {double($y) / $dbu}]] \
    -orientation R0
}
