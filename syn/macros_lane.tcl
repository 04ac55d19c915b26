# Macros of one pooling lane in two columns at the left and right core edges, so that the
# middle of the core is free of macros from bottom to top. Every macro blocks Metal2 to
# Metal4, and rows of macros across the core left only one narrow corridor for vertical
# routes. In each column the macros are stacked as back-to-back pairs, the lower one upright
# with its pins facing down and the upper one mirrored with its pins facing up, and every
# pin edge borders a channel that opens toward the middle.
source [file join [file dirname [info script]] macros_common.tcl]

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

# SIZES
set pool_height 385.37
set narrow_width 526.03
set height 74.87
set pair_step [expr {ceil($height / $row) * $row}]
set pair_height [expr {$pair_step + $height}]

proc put_pair {lower upper x y} {
  global pair_step
  put $lower $x $y R0
  put $upper $x [expr {$y + $pair_step}] MX
}

# LEFT COLUMN
# The pool on the bottom edge, then the list pair and the sorted pair.
set channel [expr {($core_height - $pool_height - 2 * $pair_height) / 3}]
set y_list [snap [expr {$pool_height + $channel}] $row]
set y_sorted [snap [expr {$y_list + $pair_height + $channel}] $row]
put [lindex $pool 0] 0 0 MX
put_pair [lindex $list 0] [lindex $list 1] 0 $y_list
put_pair [lindex $sorted 0] [lindex $sorted 1] 0 $y_sorted

# RIGHT COLUMN
# Partial tables: one on each edge facing inward and three pairs between them.
set x_right [expr {floor(($core_width - $narrow_width) / $site) * $site}]
set channel [expr {($core_height - 2 * $height - 3 * $pair_height) / 4}]
set y_top [expr {floor(($core_height - $height) / $row) * $row}]
put [lindex $table 0] $x_right 0 MX
set y [expr {$height}]
for {set pair 0} {$pair < 3} {incr pair} {
  set y [snap [expr {$y + $channel}] $row]
  put_pair [lindex $table [expr {1 + 2 * $pair}]] [lindex $table [expr {2 + 2 * $pair}]] \
    $x_right $y
  set y [expr {$y + $pair_height}]
}
if {$y > $y_top} {
  error "core too short for the partial table column"
}
put [lindex $table 7] $x_right $y_top R0
