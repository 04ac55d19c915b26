yosys read_slang --keep-hierarchy -D SYNTHESIS --top cb_snn -G NumPorts=2 -G ChPerPort=8 -G NumCores=2 -G CoreLanes=4 -f rtl/cb_snn.f
yosys hierarchy -check -top cb_snn
yosys proc
yosys opt_clean
yosys check -assert
yosys flatten
yosys opt_clean
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
yosys check -assert
