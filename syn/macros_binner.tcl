# Macros of the binner front end in two columns, the sample queues at the left core edge and
# the descriptor queue at the right, so that the logic between them has the core from bottom to
# top. Every macro blocks Metal2 to Metal4. In each column the macros are stacked as
# back-to-back pairs, the lower one upright with its pins facing down and the upper one
# mirrored with its pins facing up. No macro touches the top or bottom core edge, because the
# pins of the partition sit on those edges.
set row 3.78
set site 0.48
set core [ord::get_db_core]
set core_llx [ord::dbu_to_microns [$core xMin]]
set core_lly [ord::dbu_to_microns [$core yMin]]
set core_urx [ord::dbu_to_microns [$core xMax]]
set core_ury [ord::dbu_to_microns [$core yMax]]
set core_width [expr {$core_urx - $core_llx}]
set core_height [expr {$core_ury - $core_lly}]

set queue {}
set desc {}
foreach inst [find_macros] {
  set name [$inst getName]
  set master [[$inst getMaster] getName]
  if {[string match *1024x32* $master]} {
    lappend queue $name
  } elseif {[string match *64x32* $master] || [string match *64x22* $master]} {
    lappend desc $name
  }
}
set queue [lsort -dictionary $queue]
set desc [lsort -dictionary $desc]
if {[llength $queue] != 4 || [llength $desc] != 10} {
  error "expected four 1024x32 and ten 64x32 or 64x22 macros, found $queue $desc"
}

# SIZES AND GRID
set queue_height 385.37
set desc_height 74.87

proc snap {value step} {
  return [expr {ceil($value / $step - 1e-6) * $step}]
}

proc put {name x y orientation} {
  global core_llx core_lly
  place_macro -macro_name $name -location [list [expr {$core_llx + $x}] \
    [expr {$core_lly + $y}]] -orientation $orientation
}

# Pairs from the bottom up, with equal channels below, between and above them. The x_proc
# returns the left edge of each macro.
proc put_column {names height x_proc} {
  global row core_height
  set pair_step [snap $height $row]
  set pair_height [expr {$pair_step + $height}]
  set pairs [expr {[llength $names] / 2}]
  set channel [expr {($core_height - $pairs * $pair_height) / ($pairs + 1)}]
  if {$channel < 2 * $row} {
    error "core too short for a column of [llength $names] macros"
  }
  set y 0
  for {set pair 0} {$pair < $pairs} {incr pair} {
    set y [snap [expr {$y + $channel}] $row]
    set lower [lindex $names [expr {2 * $pair}]]
    set upper [lindex $names [expr {2 * $pair + 1}]]
    put $lower [$x_proc $lower] $y R0
    put $upper [$x_proc $upper] [expr {$y + $pair_step}] MX
    set y [expr {$y + $pair_height}]
  }
}

proc left_x {name} {
  return 0
}

# The 64x22 macros are narrower, and every macro of the column ends at the right core edge
proc right_x {name} {
  global core_width site
  set master [[[ord::get_db_block] findInst $name] getMaster]
  set width [ord::dbu_to_microns [$master getWidth]]
  return [expr {floor(($core_width - $width) / $site) * $site}]
}

# LEFT COLUMN
put_column $queue $queue_height left_x

# RIGHT COLUMN
put_column $desc $desc_height right_x
