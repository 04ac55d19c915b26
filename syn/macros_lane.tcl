# Macros of one pooling lane in four rows. The pool macro and one sorted-list macro sit on
# the bottom edge and three partial tables on the top edge, with their pins facing inward.
# The two middle rows hold back-to-back pairs, the lower one upright with its pins facing
# down and the upper one mirrored with its pins facing up, so every pin edge borders a
# channel of logic.
set halo 10.0
set row 3.78
set site 0.48
set core [ord::get_db_core]
set core_llx [ord::dbu_to_microns [$core xMin]]
set core_lly [ord::dbu_to_microns [$core yMin]]
set core_ury [ord::dbu_to_microns [$core yMax]]

set pool {}
set list {}
set sorted {}
set table {}
foreach inst [find_macros] {
  set name [$inst getName]
  set master [[$inst getMaster] getName]
  if {[string match *1024x32* $master]} {
    lappend pool $name
  } elseif {[string match *64x32* $master] && [string match *u_list* $name]} {
    lappend list $name
  } elseif {[string match *64x32* $master] && [string match *u_sorted* $name]} {
    lappend sorted $name
  } elseif {[string match *64x22* $master]} {
    lappend table $name
  }
}
set list [lsort $list]
set sorted [lsort $sorted]
set table [lsort $table]
if {[llength $pool] != 1 || [llength $list] != 2 || [llength $sorted] != 2 ||
    [llength $table] != 8} {
  error "expected one 1024x32, four 64x32 and eight 64x22 macros, found $pool $list $sorted $table"
}

# SIZES AND GRID
set pool_width 685.49
set pool_height 385.37
set wide_width 702.83
set narrow_width 526.03
set height 74.87
set pair_step [expr {ceil($height / $row) * $row}]
set channel 100.0

proc snap {value step} {
  return [expr {ceil($value / $step - 1e-6) * $step}]
}

proc put {name x y orientation} {
  global core_llx core_lly
  place_macro -macro_name $name -location [list [expr {$core_llx + $x}] \
    [expr {$core_lly + $y}]] -orientation $orientation
}

set right_x [snap [expr {$wide_width + 2 * $halo}] $site]
set y_bottom_row2 [snap [expr {$pool_height + $channel}] $row]
set y_bottom_row3 [snap [expr {$y_bottom_row2 + $pair_step + $height + $channel}] $row]
set y_top [expr {floor(($core_ury - $core_lly - $height) / $row) * $row}]
if {$y_bottom_row3 + $pair_step + $height + $channel > $y_top + 1.0} {
  error "core too short for the lane macro rows"
}

# BOTTOM EDGE
put [lindex $pool 0] 0 0 MX
put [lindex $sorted 0] [snap [expr {$pool_width + 2 * $halo}] $site] 0 MX

# MIDDLE ROWS
put [lindex $list 0] 0 $y_bottom_row2 R0
put [lindex $list 1] 0 [expr {$y_bottom_row2 + $pair_step}] MX
put [lindex $table 0] $right_x $y_bottom_row2 R0
put [lindex $table 1] $right_x [expr {$y_bottom_row2 + $pair_step}] MX

put [lindex $sorted 1] 0 $y_bottom_row3 R0
put [lindex $table 2] 0 [expr {$y_bottom_row3 + $pair_step}] MX
put [lindex $table 3] $right_x $y_bottom_row3 R0
put [lindex $table 4] $right_x [expr {$y_bottom_row3 + $pair_step}] MX

# TOP EDGE
set step [snap [expr {$narrow_width + 2 * $halo}] $site]
for {set index 0} {$index < 3} {incr index} {
  put [lindex $table [expr {5 + $index}]] [expr {$index * $step}] $y_top R0
}
