source $::env(SCRIPTS_DIR)/load.tcl

set routed $::env(ROUTED_DIR)
if {[file normalize $routed] eq [file normalize $::env(RESULTS_DIR)]} {
  error "ROUTED_DIR is the results folder of this run, give the repair a new WORK_HOME"
}
foreach name {5_2_route.odb 5_1_grt.sdc} {
  if {![file exists $routed/$name]} {
    error "no $name in $routed"
  }
}

set net_name net26067
set diode_master sg13g2_antennanp
set diode_name ANTENNA_ECO_1
set diode_origin {102240 986580}

# LOAD
source $::env(SCRIPTS_DIR)/read_liberty.tcl
read_db $routed/5_2_route.odb
read_sdc $routed/5_1_grt.sdc
if {[file exists $::env(PLATFORM_DIR)/derate.tcl]} {
  source $::env(PLATFORM_DIR)/derate.tcl
}
source $::env(PLATFORM_DIR)/setRC.tcl
set_propagated_clock [all_clocks]

set block [ord::get_db_block]
set net [$block findNet $net_name]
if {$net eq "NULL"} {
  error "no net $net_name in $routed/5_2_route.odb"
}
utl::set_metrics_stage "eco_before__{}"
check_antennas -net $net_name -verbose

# DIODE ON THE METAL2 TRUNK
# The trunk runs on Metal2 from y = 848.6 to 1043.5 um between two Metal3 branches, and its only
# gate below Metal3 is place26065/A. The flow's diodes went next to the upper Via2, where the
# router tied them to Metal3, so this one sits under the trunk at x = 102.9 um. The net is also
# routed globally again, because detailed routing alone keeps the old guides and their trunk.
utl::set_metrics_stage "eco__{}"
global_route -start_incremental
set diode [odb::dbInst_create $block [[ord::get_db] findMaster $diode_master] $diode_name]
set row_orient ""
foreach row [$block getRows] {
  if {[lindex [$row getOrigin] 1] == [lindex $diode_origin 1]} {
    set row_orient [$row getOrient]
  }
}
$diode setOrient $row_orient
$diode setLocation {*}$diode_origin
$diode setPlacementStatus PLACED
[$diode findITerm A] connect $net
odb::dbWire_destroy [$net getWire]
global_route -end_incremental
check_placement

# ROUTE
# Started on a stored route, the detailed router rips up and reroutes every clock net with a
# spacing rule (CTS_NDR_0 and 1), so the rules are taken off for this step and put back after it.
# Their widths are the defaults, so the clock wires keep their shapes, and no clock wire lies
# within 140 um of the net.
utl::teeFileBegin $::env(LOG_DIR)/5_2_route.log
utl::open_metrics $::env(LOG_DIR)/5_2_route.json
utl::set_metrics_stage "detailedroute__{}"
set clock_rules {}
foreach other [$block getNets] {
  set rule [$other getNonDefaultRule]
  if {$rule ne "NULL"} {
    lappend clock_rules $other $rule
    $other setNonDefaultRule NULL
  }
}
detailed_route -output_drc $::env(REPORTS_DIR)/5_route_drc.rpt \
  -output_maze $::env(RESULTS_DIR)/maze.log -droute_end_iter 64 -verbose 1
foreach {other rule} $clock_rules {
  $other setNonDefaultRule $rule
}
check_antennas -report_file $::env(REPORTS_DIR)/drt_antennas.log
if {![design_is_routed]} {
  error "Design has unrouted nets."
}
utl::set_metrics_stage "eco_after__{}"
check_antennas -net $net_name -verbose
utl::close_metrics $::env(LOG_DIR)/5_2_route.json
write_db $::env(RESULTS_DIR)/5_2_route.odb
utl::teeFileEnd

# FILL
filler_placement $::env(FILL_CELLS)
check_placement

# FINAL
utl::teeFileBegin $::env(LOG_DIR)/6_report.log
utl::open_metrics $::env(LOG_DIR)/6_report.json
utl::set_metrics_stage "finish__{}"
global_connect
write_db $::env(RESULTS_DIR)/6_final.odb
file copy -force $routed/5_1_grt.sdc $::env(RESULTS_DIR)/6_final.sdc
write_verilog $::env(RESULTS_DIR)/6_final.v -remove_cells [find_physical_only_masters]

define_process_corner -ext_model_index 0 X
extract_parasitics -ext_model_file $::env(RCX_RULES)
write_spef $::env(RESULTS_DIR)/6_final.spef
file delete $::env(DESIGN_NAME).totCap
read_spef $::env(RESULTS_DIR)/6_final.spef

report_cell_usage

# report_metrics redirects its output to its report, which the log's tee does not allow
utl::teeFileEnd
report_metrics 6 "finish"
utl::teeFileAppendBegin $::env(LOG_DIR)/6_report.log
source $::env(POST_FINAL_REPORT_TCL)
utl::close_metrics $::env(LOG_DIR)/6_report.json
utl::teeFileEnd
