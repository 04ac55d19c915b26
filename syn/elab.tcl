yosys read_slang --keep-hierarchy -D SYNTHESIS --top cb_snn -f rtl/cb_snn.f
yosys hierarchy -check -top cb_snn
yosys proc
yosys opt_clean
yosys check -assert
yosys flatten
yosys opt_clean
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
yosys check -assert
