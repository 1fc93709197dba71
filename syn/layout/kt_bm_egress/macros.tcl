# SETTINGS
# Lengths in um. The column height leaves room above and below for the cells and the pins.
set channel 12.96
set left_margin 19.872
set row_gap 1.08
set track_pitch 0.048
set pin_offset 0.024
set edge_margin 10.0

# The core's M5 supply stripes repeat every 5.4 um from the core edge. In the first layout
# at 36 % the columns whose pin edge lay 1.5 to 1.8 um past a stripe period routed with 5
# violations at their pins, the others with 580 to 710 each, so every column starts at
# that phase.
set stripe_pitch 5.4
set pin_phase 1.6

# Cells keep off each macro by so many um: pin side, back, below, above.
set halo {2.0 0.54 0.54 0.54}

# MACROS IN NAME ORDER
# Dictionary order compares the row indices as numbers, so row 10 follows row 9, and the
# macros of one RAM sit together.
set block [ord::get_db_block]
set names {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend names [$inst getName]
  }
}
set names [lsort -dictionary $names]

set core [$block getCoreArea]
set core_x [ord::dbu_to_microns [$core xMin]]
set core_y [ord::dbu_to_microns [$core yMin]]
set core_height [expr {[ord::dbu_to_microns [$core yMax]] - $core_y}]
set core_right [ord::dbu_to_microns [$core xMax]]
set column_height [expr {$core_height - 2.0 * $edge_margin}]
set bottom [expr {$core_y + floor($edge_margin / 0.27) * 0.27}]

# COLUMNS
# Every RAM macro has all of its signal pins on its left edge, on M4. The macros stand
# unrotated in columns, so that the pins of a column face a channel of their own, which the
# back of the column before closes. With pins facing the back of a close macro the router
# left its violations at those pins.
proc stripe_aligned {x} {
  global core_x stripe_pitch pin_phase
  set periods [expr {ceil(($x - $core_x - $pin_phase) / $stripe_pitch)}]
  return [expr {$core_x + $periods * $stripe_pitch + $pin_phase}]
}

set x [stripe_aligned [expr {$core_x + $left_margin}]]
set y $bottom
set column_width 0.0
set columns 1

foreach name $names {
  set inst [$block findInst $name]
  set master [$inst getMaster]
  set width [ord::dbu_to_microns [$master getWidth]]
  set height [ord::dbu_to_microns [$master getHeight]]

  if {$y + $height > $bottom + $column_height} {
    set x [stripe_aligned [expr {$x + $column_width + $channel}]]
    set y $bottom
    set column_width 0.0
    incr columns
  }

  # The pin edge goes where the router's M5 tracks meet the pins from just outside the
  # macro. Elsewhere it reached some pins from inside, against the macro's M4 supply rails.
  set pin_x [expr {ceil(($x - $pin_offset) / $track_pitch) * $track_pitch + $pin_offset}]
  if {$pin_x + $width + $channel > $core_right} {
    error "macro $name ends past the core at x = [format %.1f [expr {$pin_x + $width}]] um"
  }
  place_macro -macro_name $name -location [list $pin_x $y] -orientation R0

  set box [$inst getBBox]
  lassign [lmap side $halo { ord::microns_to_dbu $side }] pin_side back below above
  odb::dbBlockage_create $block [expr {[$box xMin] - $pin_side}] [expr {[$box yMin] - $below}] \
      [expr {[$box xMax] + $back}] [expr {[$box yMax] + $above}] $inst

  set y [expr {$y + $height + $row_gap}]
  set column_width [expr {max($column_width, $width)}]
}

puts "Placed [llength $names] macros in $columns columns, the last ending at x = [format %.1f [expr {$x + $column_width}]] um"
