# Synapse macros of one core slice: the two 64-bit macros on the bottom and top edges with
# their pins facing the logic between them, and the check-bit macro beside the top one.
set halo 10.0
set core [ord::get_db_core]
set core_llx [ord::dbu_to_microns [$core xMin]]
set core_lly [ord::dbu_to_microns [$core yMin]]
set core_ury [ord::dbu_to_microns [$core yMax]]

set wide {}
set narrow {}
foreach inst [find_macros] {
  set master [[$inst getMaster] getName]
  if {[string match *512x64* $master]} {
    lappend wide [$inst getName]
  } elseif {[string match *512x16* $master]} {
    lappend narrow [$inst getName]
  }
}
set wide [lsort $wide]
if {[llength $wide] != 2 || [llength $narrow] != 1} {
  error "expected two 512x64 macros and one 512x16 macro, found $wide $narrow"
}

set height 191.34
set wide_width 784.48
set top_y [expr {floor(($core_ury - $height) / 3.78) * 3.78}]
place_macro -macro_name [lindex $wide 0] -location [list $core_llx $core_lly] -orientation MX
place_macro -macro_name [lindex $wide 1] -location [list $core_llx $top_y] -orientation R0
place_macro -macro_name [lindex $narrow 0] \
  -location [list [expr {$core_llx + $wide_width + 2 * $halo + 0.08}] $top_y] -orientation R0
