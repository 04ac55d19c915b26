source [file join [file dirname [info script]] macros_common.tcl]

set queue {}
set desc {}
set narrow {}
foreach inst [find_macros] {
  set name [$inst getName]
  set master [[$inst getMaster] getName]
  if {[string match *1024x32* $master]} {
    lappend queue $name
  } elseif {[string match *64x32* $master]} {
    lappend desc $name
  } elseif {[string match *64x22* $master]} {
    lappend narrow $name
  }
}
set queue [lsort -dictionary $queue]
set desc [lsort -dictionary $desc]
set narrow [lsort -dictionary $narrow]
if {[llength $queue] != 4 || [llength $desc] != 8 || [llength $narrow] != 2} {
  error "expected four 1024x32, eight 64x32 and two 64x22 macros, found $queue $desc $narrow"
}

# SIZES
set queue_height 385.37
set desc_height 74.87
set pair_step [snap $desc_height $row]
set pair_height [expr {$pair_step + $desc_height}]

proc width_of {name} {
  set master [[[ord::get_db_block] findInst $name] getMaster]
  return [ord::dbu_to_microns [$master getWidth]]
}

proc left_x {name} {
  return 0
}

proc right_x {name} {
  global core_width site
  return [expr {floor(($core_width - [width_of $name]) / $site) * $site}]
}

# Bottom to top: queue, pair, single, pair, queue, with equal channels between them. Every
# macro blocks Metal2 to Metal4, which carry all vertical routes, so two balanced columns leave
# the logic the widest strip. The x_proc returns the left edge of each macro.
proc put_column {queues pairs single x_proc} {
  global row core_height queue_height desc_height pair_step pair_height
  set y_top [expr {floor(($core_height - $queue_height) / $row) * $row}]
  set free [expr {$y_top - $queue_height - 2 * $pair_height - $desc_height}]
  set channel [expr {$free / 4}]
  if {$channel < 2 * $row} {
    error "core too short for a column of [expr {[llength $pairs] + 3}] macros"
  }

  set bottom [lindex $queues 0]
  set top [lindex $queues 1]
  put $bottom [$x_proc $bottom] 0 MX
  put $top [$x_proc $top] $y_top R0

  set y [snap [expr {$queue_height + $channel}] $row]
  foreach {lower upper} [lrange $pairs 0 1] {
    put $lower [$x_proc $lower] $y R0
    put $upper [$x_proc $upper] [expr {$y + $pair_step}] MX
  }
  set y [snap [expr {$y + $pair_height + $channel}] $row]
  put $single [$x_proc $single] $y R0
  set y [snap [expr {$y + $desc_height + $channel}] $row]
  foreach {lower upper} [lrange $pairs 2 3] {
    put $lower [$x_proc $lower] $y R0
    put $upper [$x_proc $upper] [expr {$y + $pair_step}] MX
  }
  if {$y + $pair_height > $y_top} {
    error "column overlaps the top queue"
  }
}

# LEFT COLUMN
put_column [lrange $queue 0 1] [lrange $desc 0 3] [lindex $narrow 0] left_x

# RIGHT COLUMN
put_column [lrange $queue 2 3] [lrange $desc 4 7] [lindex $narrow 1] right_x
