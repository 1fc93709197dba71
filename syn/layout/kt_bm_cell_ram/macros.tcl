# SETTINGS
# Lengths in um. The column height leaves room above and below for the cells and the pins.
set channel 40.0
set back_gap 2.16
set left_margin 15.552
set row_gap 1.08
set track_pitch 0.048
set pin_offset 0.024
set column_height 340.0

# Cells keep off each macro by so many um: pin side, back, below, above.
set halo {2.0 0.54 0.54 0.54}

# MACROS BY BANK, HALF AND ROW
# Each column holds one half of a data bank, the four macros that share its 256 bits of
# write data. The link RAM comes last.
set block [ord::get_db_block]
set keyed {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    set name [$inst getName]
    set plain [string map {\\ {}} $name]
    if {[regexp {g_bank\[(\d+)\].*gen_row\[(\d+)\]\.gen_column\[(\d+)\]} $plain -> bank row half]} {
      lappend keyed [list [format "0 %d %d %02d" $bank $half $row] $name]
    } else {
      lappend keyed [list "1 $name" $name]
    }
  }
}
set names {}
foreach entry [lsort -dictionary -index 0 $keyed] {
  lappend names [lindex $entry 1]
}

set core [$block getCoreArea]
set core_x [ord::dbu_to_microns [$core xMin]]
set core_y [ord::dbu_to_microns [$core yMin]]
set core_height [expr {[ord::dbu_to_microns [$core yMax]] - $core_y}]
set bottom [expr {$core_y + floor(($core_height - $column_height) / 2.0 / 0.27) * 0.27}]

# COLUMNS
# Every RAM macro has all of its signal pins on one edge, on M4. The two halves of a bank
# face each other across a wide channel, which holds the bank's read multiplexer and the
# wires of both halves, and the next bank stands back to back with it. A channel of 13 um
# was too narrow for the 3,400 wires that crossed it.
set x [expr {$core_x + $left_margin}]
set y $bottom
set column_width 0.0
set column 0

foreach name $names {
  set inst [$block findInst $name]
  set master [$inst getMaster]
  set width [ord::dbu_to_microns [$master getWidth]]
  set height [ord::dbu_to_microns [$master getHeight]]

  if {$y + $height > $bottom + $column_height} {
    set gap [expr {$column % 2 == 0 ? $channel : $back_gap}]
    set x [expr {$x + $column_width + $gap}]
    set y $bottom
    set column_width 0.0
    incr column
  }

  # The pin edge goes where the router's M5 tracks meet the pins from just outside the
  # macro. Elsewhere it reached some pins from inside, against the macro's M4 supply rails.
  # Even columns are mirrored, with their pins on the right.
  if {$column % 2 == 0} {
    set orient MY
    set edge [expr {ceil(($x + $width) / $track_pitch) * $track_pitch}]
    set place_x [expr {$edge - $width}]
  } else {
    set orient R0
    set place_x [expr {ceil(($x - $pin_offset) / $track_pitch) * $track_pitch + $pin_offset}]
  }
  place_macro -macro_name $name -location [list $place_x $y] -orientation $orient

  set box [$inst getBBox]
  lassign [lmap side $halo { ord::microns_to_dbu $side }] pin_side back below above
  if {$orient eq "MY"} {
    lassign [list $back $pin_side] pin_side back
  }
  odb::dbBlockage_create $block [expr {[$box xMin] - $pin_side}] [expr {[$box yMin] - $below}] \
      [expr {[$box xMax] + $back}] [expr {[$box yMax] + $above}] $inst

  set y [expr {$y + $height + $row_gap}]
  set column_width [expr {max($column_width, $place_x + $width - $x)}]
}

puts "Placed [llength $names] macros in [expr {$column + 1}] columns, the last ending at x = [format %.1f [expr {$x + $column_width}]] um"
