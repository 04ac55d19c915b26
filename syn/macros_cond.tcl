# The history macro sits on the bottom edge at the left, mirrored so that its pins face up into
# the core.
set macros [find_macros]
if {[llength $macros] != 1} {
  error "expected the history macro only, found [llength $macros] macros"
}
set core [ord::get_db_core]
place_macro -macro_name [[lindex $macros 0] getName] \
  -location [list [ord::dbu_to_microns [$core xMin]] [ord::dbu_to_microns [$core yMin]]] \
  -orientation MX
