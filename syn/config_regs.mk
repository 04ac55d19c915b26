include $(dir $(lastword $(MAKEFILE_LIST)))common.mk

export DESIGN_NAME = cb_regs_flat
export DESIGN_NICKNAME = cb_regs
export VERILOG_FILES += $(PROJ_DIR)/syn/cb_regs_flat.sv
export SYNTH_HIERARCHICAL = 0

# The die is sized for about 36 % utilization once the synthesis buffers are removed, because
# placement adds port and fanout buffers (the first run went from 63 % to 77 % on a smaller die)
# and the 0.45 ns hold repair adds about 12,000 delay cells. On the 1140 um die of the first run
# global routing then overflowed at 1,334 edges on Metal2 to Metal5.
export DIE_AREA = 0 0 1300 1300
export CORE_AREA = 20 20 1280 1280
export REMOVE_ABC_BUFFERS = 1
export PLACE_DENSITY = 0.65

# The routed tree and wires took up to 0.31 ns of hold slack from flop to output paths after
# the clock tree stage (first runs of the registers and the pooling lane), which left them short
# at the fast corner with the shared 0.2 ns margin. As in the lane, hold is repaired to 0.45 ns,
# and the buffer limit is raised to 40 % of the instances, because the larger margin puts delay
# cells on every short flop to flop path as well.
export HOLD_SLACK_MARGIN = 0.45
export PRE_CTS_TCL = $(PROJ_DIR)/syn/repair_limit.tcl
export PRE_GLOBAL_ROUTE_TCL = $(PROJ_DIR)/syn/repair_limit.tcl

