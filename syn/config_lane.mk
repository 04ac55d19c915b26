include $(dir $(lastword $(MAKEFILE_LIST)))common.mk

export DESIGN_NAME = cb_pool_lane_flat
export DESIGN_NICKNAME = cb_pool_lane
export VERILOG_FILES += $(PROJ_DIR)/syn/cb_pool_lane_flat.sv
export SYNTH_HIERARCHICAL = 0

# Lane 0 with its thirteen two-port macros (eight partial tables, four sort lists, the pool).
# The macros take 0.79 mm2 and the logic 0.33 mm2, which gives 64 % utilization once the
# synthesis buffers are removed, with the standard cells at 34 % of the core.
export DIE_AREA = 0 0 1680 1120
export CORE_AREA = 20 20 1660 1100
export REMOVE_ABC_BUFFERS = 1
export MACRO_PLACEMENT_TCL = $(PROJ_DIR)/syn/macros_lane.tcl
export MACRO_PLACE_HALO = 10 10
export PLACE_DENSITY = 0.65

# Pins on the bottom and top edges between the macro columns, where the logic sits
export PLACE_PINS_ARGS = -exclude left:* -exclude right:* -exclude bottom:0-745 \
  -exclude bottom:1110-1680 -exclude top:0-745 -exclude top:1110-1680
export PRE_CTS_TCL = $(PROJ_DIR)/syn/repair_limit.tcl
export PRE_GLOBAL_ROUTE_TCL = $(PROJ_DIR)/syn/repair_limit.tcl

# Repair after global routing stopped with an internal error of the incremental router (heap
# underflow during 3D maze routing), so the lane keeps the repair of placement and clock tree.
export SKIP_INCREMENTAL_REPAIR = 1

# Without the repair after global routing, the hold slack of the clock tree stage fell by up to
# 0.28 ns by the final report (the routed tree and wires), which left 12 flop to output paths
# 0.07 ns short at the fast corner with the shared 0.2 ns margin. The lane repairs hold at the
# clock tree stage to 0.45 ns instead.
export HOLD_SLACK_MARGIN = 0.45

# With the registered flush event, the third run still had its clock tree stage's hold repair
# stop at a setup slack of +0.02 ns, and global routing then took the path from remaining_q to
# flush_gsn_q, with seven delay cells, to -0.52 ns, which nothing repairs after global routing.
# Hold repair therefore keeps 0.6 ns of setup slack, and setup is repaired to that margin too.
export SETUP_SLACK_MARGIN = 0.6
