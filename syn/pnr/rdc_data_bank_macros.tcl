# Data bank macro placement
#
# Every read bit is a 16-way OR across the macros of one tile, so the macros
# of a tile sit in four quads of four. The macros of a quad face a channel
# and are flipped so that their read pins meet at its centre. Tile 0 takes
# the left half of the die and tile 1 the right half.

set macro_width 33.25
set macro_height 84.0
set channel 16.0
set seam 8.0
set quad_gap 10.0
set row_gap 10.0
set origin 12.0

set quad_width [expr {2 * $macro_width + $channel}]
set quad_height [expr {2 * $macro_height + $seam}]

# Place the four ways of one quad, pins toward its centre
proc place_quad {tile first_way quad_x quad_y} {
  set right_x [expr {$quad_x + $::macro_width + $::channel}]
  set upper_y [expr {$quad_y + $::macro_height + $::seam}]
  set spots [list \
    [list $quad_x $quad_y R180] \
    [list $right_x $quad_y MX] \
    [list $quad_x $upper_y MY] \
    [list $right_x $upper_y R0]]
  foreach spot $spots way [list $first_way [expr {$first_way + 1}] \
    [expr {$first_way + 2}] [expr {$first_way + 3}]] {
    lassign $spot x y orientation
    place_macro -macro_name "g_way\[$way\].u_way.g_tile\[$tile\].g_256.u_macro" \
      -location [list $x $y] -orientation $orientation
  }
}

# Lay out two columns and two rows of quads for each tile
foreach tile {0 1} {
  foreach column {0 1} {
    foreach row {0 1} {
      set quad [expr {$column + 2 * $row}]
      set quad_x [expr {$origin + (2 * $tile + $column) * ($quad_width + $quad_gap)}]
      set quad_y [expr {$origin + $row * ($quad_height + $row_gap)}]
      place_quad $tile [expr {4 * $quad}] $quad_x $quad_y
    }
  }
}
