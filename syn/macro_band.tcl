# Memory macros in columns above and below a band of cells across the middle of the core
# The macros are placed four to a column in name order, so that the tiles of one RAM share a column,
# two at the bottom of the core and two at the top. Columns go in pairs whose pins face each other across
# a channel with rows of its own, where the tie cells and buffers of those pins are placed. The lower
# two macros of a column are mirrored so that their read data pins lie on the side nearer the band.

proc dh_place_macro_band {} {
  set channel 10.0
  set pair_gap 4.0
  set row_gap 4.0
  set margin 3.0

  set block [ord::get_db_block]
  set dbu [$block getDbUnitsPerMicron]
  set core [$block getCoreArea]
  set core_lx [expr {[$core xMin] / double($dbu)}]
  set core_ly [expr {[$core yMin] / double($dbu)}]
  set core_ux [expr {[$core xMax] / double($dbu)}]
  set core_uy [expr {[$core yMax] / double($dbu)}]

  set macros [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} [find_macros]]
  set master [[lindex $macros 0] getMaster]
  set width [expr {[$master getWidth] / double($dbu)}]
  set height [expr {[$master getHeight] / double($dbu)}]
  set columns [expr {([llength $macros] + 3) / 4}]
  set pairs [expr {($columns + 1) / 2}]

  # Pairs of columns centred across the core
  set pair_width [expr {2 * $width + $channel}]
  set array_width [expr {$pairs * $pair_width + ($pairs - 1) * $pair_gap}]
  set left [expr {$core_lx + ($core_ux - $core_lx - $array_width) / 2.0}]
  if {$left < $core_lx + $margin} {
    error "macro_band: $columns columns of macros do not fit across the core"
  }

  # Rows from the bottom, two below the band and two above it
  set lower [expr {$core_ly + $margin}]
  set upper [expr {$core_uy - $margin - 2 * $height - $row_gap}]
  set rows [list $lower [expr {$lower + $height + $row_gap}] $upper [expr {$upper + $height + $row_gap}]]
  set band [expr {$upper - $lower - 2 * $height - $row_gap}]
  if {$band < 2 * $channel} {
    error "macro_band: the core leaves no band between the macro rows"
  }

  # Pins on the left edge of an upright macro: the left column of a pair turns them to its right side
  set index 0
  foreach macro $macros {
    set column [expr {$index / 4}]
    set row [expr {$index % 4}]
    set x [expr {$left + ($column / 2) * ($pair_width + $pair_gap)}]
    if {$column % 2} {
      set x [expr {$x + $width + $channel}]
      set orientation [expr {$row < 2 ? "MX" : "R0"}]
    } else {
      set orientation [expr {$row < 2 ? "R180" : "MY"}]
    }
    place_macro -macro_name [$macro getName] -location [list $x [lindex $rows $row]] \
      -orientation $orientation
    incr index
  }
  puts "macro_band: [llength $macros] macros in $columns columns, band of [format %.1f $band] um"
}

dh_place_macro_band
