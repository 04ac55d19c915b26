# LIBRARIES
set sram_dir $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib
set std_dir $::env(FLOW_HOME)/platforms/ihp-sg13g2/lib
define_corners slow fast
read_liberty -corner slow $std_dir/sg13g2_stdcell_slow_1p08V_125C.lib
read_liberty -corner fast $std_dir/sg13g2_stdcell_fast_1p32V_m40C.lib
foreach macro [split [string trim $::env(CB_SRAMS)]] {
  read_liberty -corner slow $sram_dir/${macro}_slow_1p08V_125C.lib
  read_liberty -corner fast $sram_dir/${macro}_fast_1p32V_m55C.lib
}

# DESIGN
read_verilog $::env(NETLIST)
link_design [expr {[info exists ::env(STA_TOP)] ? $::env(STA_TOP) : "cb_snn"}]
read_sdc $::env(SDC)
