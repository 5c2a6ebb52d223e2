# Macro placement of the output unit: the seven skid-buffer register files
# stand in two back-to-back pairs of columns, two high, so that every pin
# edge faces open rows and no pin edge faces another macro.
#
# The pins are short M4 stubs on one edge, 24 nm from the ends of the
# macro's M4 supply rails. The router reaches them by a via from M5, and a
# via on the pins or behind them puts its M4 pad against the rails. So every
# macro is put where an M5 track runs 12 nm outside its pin edge, and its
# pins sit on M4 tracks.
set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]
set core_lx [expr {double([$core xMin]) / $dbu}]
set core_ly [expr {double([$core yMin]) / $dbu}]
set core_ux [expr {double([$core xMax]) / $dbu}]
set core_uy [expr {double([$core yMax]) / $dbu}]

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [$inst getName]
  }
}
set macros [lsort -dictionary $macros]

set width 8.36
set height 33.6

# The columns of a pair stand at least 0.1 um apart. Snapped to the tracks
# they would otherwise be 8 nm apart, and the low metals of the two blocks
# then break the spacing rules.
set gap 0.1

# free width: a quarter on each outer side, half between the pairs
set free [expr {$core_ux - $core_lx - 4 * $width - 2 * $gap}]
set pair_x [list [expr {$core_lx + $free / 4}] [expr {$core_lx + 3 * $free / 4 + 2 * $width + $gap}]]
set stack_y [expr {$core_ly + ($core_uy - $core_ly - 2 * $height) / 2}]

# slots: pair, side (0 pins left, 1 pins right), level
set slots {}
foreach pair {0 1} {
  foreach side {0 1} {
    foreach level {0 1} {
      lappend slots [list $pair $side $level]
    }
  }
}

# nm from the macro's origin to the M5 track for its pins, by orientation
set pin_track [dict create R0 -12 MY 8372]

# smallest position at or above value on the grid
proc snap_up {value pitch offset} {
  expr {$offset + int(ceil(($value - $offset) / double($pitch))) * $pitch}
}

# M5 and M4 tracks of the platform, nm from the die origin: offset, pitch
set m5 {12 48}
set m4 {12 48}

# The right column of a pair is snapped from the left one.
foreach name $macros slot [lrange $slots 0 [expr {[llength $macros] - 1}]] {
  lassign $slot pair side level
  set orientation [expr {$side ? "MY" : "R0"}]
  set track [dict get $pin_track $orientation]
  set left [snap_up [expr {round([lindex $pair_x $pair] * $dbu) - 12}] {*}[lreverse $m5]]
  set x [expr {$left + 12 + $side * round(($width + $gap) * $dbu)}]
  set x [expr {[snap_up [expr {$x + $track}] {*}[lreverse $m5]] - $track}]
  set y [expr {round(($stack_y + $level * $height) * $dbu)}]
  set y [expr {[snap_up [expr {$y + 60}] {*}[lreverse $m4]] - 60}]
  place_macro -macro_name $name -location [list [expr {double($x) / $dbu}] [expr {double($y) / $dbu}]] \
    -orientation $orientation -exact
}
