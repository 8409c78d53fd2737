# Macro grid of the full-size input memory run
#
# The macro placer found no solution for 320 macros, so we place them by
# hand. Each group of 16 macros stands in two columns of eight, mirrored so
# that both columns face one routing channel with their pins. Ten groups
# make a row of groups, and two rows sit either side of a band for the
# register copies and the read picks.

set macro_width 8.36
set macro_pitch 34.8
set channel 16.0
set group_gap 12.0
set band 40.0
set origin_x 10.0
set origin_y 10.0
set groups_per_row 10
set groups_per_branch 4
set column_macros 8

set group_pitch [expr {2 * $macro_width + $channel + $group_gap}]
set row_height [expr {$column_macros * $macro_pitch + $band}]
set placed 0

foreach inst [[ord::get_db_block] getInsts] {
  if { [[$inst getMaster] getType] ne "BLOCK" } {
    continue
  }
  set name [$inst getName]
  # The database keeps the brackets of generate names escaped
  set plain [string map {\\ {}} $name]
  if { ![regexp {g_branch\[(\d+)\]\.g_group\[(\d+)\]\..*g_row\[(\d+)\]} $plain -> branch leaf row] } {
    error "input memory macro $name has no place in the grid"
  }
  set group [expr {$branch * $groups_per_branch + $leaf}]
  set column [expr {$row / $column_macros}]
  set x [expr {$origin_x + ($group % $groups_per_row) * $group_pitch \
    + $column * ($macro_width + $channel)}]
  set y [expr {$origin_y + ($group / $groups_per_row) * $row_height \
    + ($row % $column_macros) * $macro_pitch}]

  # Pins sit on the macro's left edge, so the left column is mirrored
  set orientation [expr {$column == 0 ? "MY" : "R0"}]
  place_macro -macro_name $name -location [list $x $y] -orientation $orientation
  incr placed
}

puts "input memory macros placed: $placed"
