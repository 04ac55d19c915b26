include $(dir $(lastword $(MAKEFILE_LIST)))common.mk

export DESIGN_NAME = cb_noise_conditioner_flat
export DESIGN_NICKNAME = cb_noise_conditioner
export VERILOG_FILES += $(PROJ_DIR)/syn/cb_noise_conditioner_flat.sv
export SYNTH_HIERARCHICAL = 0

# Sized for about 35 % utilization at floorplan. On a 1460 um die the 0.45 ns hold repair
# (17,960 delay cells) left global routing with 106 overflowed edges on Metal3 and Metal5 in the
# upper left quarter. On a 1600 um die at a placement density of 0.55 detailed routing took
# about 30 minutes per iteration and still had 15,254 violations after its second optimization
# iteration, so the die is larger again and placement spreads the cells to 0.45.
export DIE_AREA = 0 0 1800 1800
export CORE_AREA = 20 20 1780 1780
export REMOVE_ABC_BUFFERS = 1
export PLACE_DENSITY = 0.45
export MACRO_PLACE_HALO = 10 10
export MACRO_PLACEMENT_TCL = $(PROJ_DIR)/syn/macros_cond.tcl

# The 785 um wide history macro covers the bottom edge up to Metal4 from the left corner
export PLACE_PINS_ARGS = -exclude bottom:0-830

# The first finished run missed hold by 0.18 ns at the slow corner and 0.09 ns at the fast corner
# at seven data pins of the history macro, whose hold time reaches 0.78 ns at the slow corner,
# after routing took the 0.2 ns margin of the clock tree stage. Hold is repaired to 0.45 ns, as in
# the lane, with the buffer limit raised for the delay cells of the short flop to flop paths.
export HOLD_SLACK_MARGIN = 0.45
export PRE_CTS_TCL = $(PROJ_DIR)/syn/repair_limit.tcl

# Antenna repair keeps a 30 % ratio margin after global and detailed routing, because one net
# kept a Metal2 violation through every repair of the first run on this RTL
export PRE_GLOBAL_ROUTE_TCL = $(PROJ_DIR)/syn/antenna_margin.tcl
export PRE_DETAIL_ROUTE_TCL = $(PROJ_DIR)/syn/antenna_margin.tcl
