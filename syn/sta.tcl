# Post-synthesis static timing at the slow and fast corners, without wire parasitics.
set sram_dir $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib
set std_dir $::env(FLOW_HOME)/platforms/ihp-sg13g2/lib

define_corners slow fast
read_liberty -corner slow $std_dir/sg13g2_stdcell_slow_1p08V_125C.lib
read_liberty -corner fast $std_dir/sg13g2_stdcell_fast_1p32V_m40C.lib
foreach macro [split [string trim $::env(CB_SRAMS)]] {
  read_liberty -corner slow $sram_dir/${macro}_slow_1p08V_125C.lib
  read_liberty -corner fast $sram_dir/${macro}_fast_1p32V_m55C.lib
}

read_verilog $::env(NETLIST)
link_design cb_snn
read_sdc $::env(SDC)

report_checks -path_delay max -corner slow -group_path_count 3 -format full_clock_expanded
report_checks -path_delay min -corner fast -group_path_count 3
report_checks -path_delay max -corner slow -group_path_count 400 -endpoint_path_count 1 -format end
report_tns
report_worst_slack -max
report_worst_slack -min
