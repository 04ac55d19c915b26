include $(dir $(lastword $(MAKEFILE_LIST)))common.mk

export DESIGN_NAME = cb_core_ro_flat
export DESIGN_NICKNAME = cb_core_ro
export VERILOG_FILES += $(PROJ_DIR)/syn/cb_core_ro_flat.sv
export SYNTH_HIERARCHICAL = 0

# The readout core hosts layer 1 and the readout (320 rows), so it has the same 512-row macros
# as core 0 and takes core 0's floorplan.
# The die is sized for under 50 % utilization once the synthesis buffers are removed, because
# placement buffering took an earlier run from about 50 % to 57 % at global routing.
export DIE_AREA = 0 0 1640 1580
export CORE_AREA = 20 20 1620 1560
export REMOVE_ABC_BUFFERS = 1
export MACRO_PLACEMENT_TCL = $(PROJ_DIR)/syn/macros_core.tcl
export MACRO_PLACE_HALO = 10 10
# The wide macros cover the bottom and top edges up to Metal4, so pins there could only be
# reached on Metal5 across the macros. Global routing overflowed at those pins.
export PLACE_PINS_ARGS = -exclude bottom:* -exclude top:*
export PLACE_DENSITY = 0.65

# The routed tree and wires took up to 0.31 ns of hold slack from flop to output paths after
# the clock tree stage (first runs of the registers and the pooling lane), which left them short
# at the fast corner with the shared 0.2 ns margin. As in the lane, hold is repaired to 0.45 ns,
# and the buffer limit is raised to 40 % of the instances, because the larger margin puts delay
# cells on every short flop to flop path as well.
export HOLD_SLACK_MARGIN = 0.45
export PRE_CTS_TCL = $(PROJ_DIR)/syn/repair_limit.tcl
export PRE_GLOBAL_ROUTE_TCL = $(PROJ_DIR)/syn/repair_limit.tcl
