# Cell functions come from the Liberty file, and the SRAM macros stay black boxes for their
# own Verilog models.
set std_lib $::env(FLOW_HOME)/platforms/ihp-sg13g2/lib/sg13g2_stdcell_typ_1p20V_25C.lib
set sram_dir $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib

yosys read_liberty -ignore_miss_func $std_lib
foreach macro [split [string trim $::env(CB_SRAMS)]] {
  yosys read_liberty -lib $sram_dir/${macro}_typ_1p20V_25C.lib
}
yosys read_verilog $::env(GLS_NETLIST)
yosys hierarchy -check -top cb_snn
yosys flatten
yosys hierarchy -top cb_snn
yosys opt_clean
yosys write_verilog -noattr $::env(GLS_OUT)
