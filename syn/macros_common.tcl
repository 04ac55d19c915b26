# PLACEMENT GRID
set row 3.78
set site 0.48

# CORE GEOMETRY
set core [ord::get_db_core]
set core_llx [ord::dbu_to_microns [$core xMin]]
set core_lly [ord::dbu_to_microns [$core yMin]]
set core_urx [ord::dbu_to_microns [$core xMax]]
set core_ury [ord::dbu_to_microns [$core yMax]]
set core_width [expr {$core_urx - $core_llx}]
set core_height [expr {$core_ury - $core_lly}]

# PLACEMENT PROCEDURES
proc snap {value step} {
  return [expr {ceil($value / $step - 1e-6) * $step}]
}

# Places a macro by its lower left corner relative to the core origin
proc put {name x y orientation} {
  global core_llx core_lly
  place_macro -macro_name $name -location [list [expr {$core_llx + $x}] \
    [expr {$core_lly + $y}]] -orientation $orientation
}
