include $(dir $(lastword $(MAKEFILE_LIST)))common.mk

export DESIGN_NAME = cb_pool_lane_flat
export DESIGN_NICKNAME = cb_pool_lane
export VERILOG_FILES += $(PROJ_DIR)/syn/cb_pool_lane_flat.sv
export SYNTH_HIERARCHICAL = 0

# Lane 0 with its thirteen two-port macros (eight partial tables, four sort lists, the pool).
# The macros take 0.79 mm2 and the logic 0.33 mm2. The macros stand in two columns at the side
# edges and block Metal2 to Metal4, so every vertical route runs in the strip between them. On
# a 1680 um die the strip was 411 um wide, and the incremental global routing of the repair
# after global routing found no free path for one net (GRT-0183, heap underflow during 3D maze
# routing). The die is 300 um wider, which widens the strip to 711 um.
export DIE_AREA = 0 0 1980 1120
export CORE_AREA = 20 20 1960 1100
export REMOVE_ABC_BUFFERS = 1
export MACRO_PLACEMENT_TCL = $(PROJ_DIR)/syn/macros_lane.tcl
export MACRO_PLACE_HALO = 10 10
export PLACE_DENSITY = 0.65

# Pins on the bottom and top edges between the macro columns, where the logic sits
export PLACE_PINS_ARGS = -exclude left:* -exclude right:* -exclude bottom:0-745 \
  -exclude bottom:1410-1980 -exclude top:0-745 -exclude top:1410-1980

# The lane repairs hold to 0.45 ns, because the routed tree and wires took up to 0.28 ns of the
# clock tree stage's hold slack by the final report.
export HOLD_SLACK_MARGIN = 0.45

# With the repair after global routing, done_data, in_ready and pool_stall still lost about
# 0.25 ns of hold slack from that repair's estimate to the final extraction and missed by up to
# 0.06 ns at the fast corner, so outputs are repaired with 0.3 ns more, except done_valid, whose
# earliest change in the SDC leaves it no setup room (see syn/repair_output_hold.tcl).
export PRE_CTS_TCL = $(PROJ_DIR)/syn/repair_output_hold.tcl
export PRE_GLOBAL_ROUTE_TCL = $(PROJ_DIR)/syn/repair_output_hold.tcl
export OUTPUT_HOLD_EXTRA = 0.3
export OUTPUT_HOLD_KEEP = done_valid

# With the registered flush event, the third run still had its clock tree stage's hold repair
# stop at a setup slack of +0.02 ns, and global routing then took the path from remaining_q to
# flush_gsn_q, with seven delay cells, to -0.52 ns.
# Hold repair therefore keeps 0.6 ns of setup slack, and setup is repaired to that margin too.
export SETUP_SLACK_MARGIN = 0.6
