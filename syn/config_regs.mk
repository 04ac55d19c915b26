include $(dir $(lastword $(MAKEFILE_LIST)))common.mk

export DESIGN_NAME = cb_regs_flat
export DESIGN_NICKNAME = cb_regs
export VERILOG_FILES += $(PROJ_DIR)/syn/cb_regs_flat.sv
export SYNTH_HIERARCHICAL = 0

# The die is sized for about 31 % utilization once the synthesis buffers are removed, because
# placement adds port and fanout buffers and the 0.45 ns hold repair adds several thousand delay
# cells. Global routing overflowed at 1,334 edges on a 1140 um die and at 13 edges on a 1300 um
# die, all of them horizontal and within 80 um of the right edge, where the 3,479 ports leave
# the core. The larger die and the lower placement density spread the cells behind those pins.
export DIE_AREA = 0 0 1400 1400
export CORE_AREA = 20 20 1380 1380
export REMOVE_ABC_BUFFERS = 1
export PLACE_DENSITY = 0.55

# The routed tree and wires took up to 0.31 ns of hold slack from flop to output paths after
# the clock tree stage (first runs of the registers and the pooling lane), which left them short
# at the fast corner with the shared 0.2 ns margin. As in the lane, hold is repaired to 0.45 ns,
# and the buffer limit is raised to 40 % of the instances, because the larger margin puts delay
# cells on every short flop to flop path as well.
export HOLD_SLACK_MARGIN = 0.45

# Outputs such as cfg_pq lost 0.5 ns of hold slack from the repair after global routing to the
# final extraction and missed by 0.05 ns at the fast corner, so outputs are repaired with 0.3 ns
# more, except ws_pause and ws_pq_full, whose 0.2 crossing time leaves no setup room for more
# delay cells (see syn/repair_output_hold.tcl). Hold repair keeps 0.6 ns of setup slack, as in the
# binner and the lane.
export PRE_CTS_TCL = $(PROJ_DIR)/syn/repair_output_hold.tcl
export PRE_GLOBAL_ROUTE_TCL = $(PROJ_DIR)/syn/repair_output_hold.tcl
export OUTPUT_HOLD_EXTRA = 0.3
export OUTPUT_HOLD_KEEP = ws_pause ws_pq_full
export SETUP_SLACK_MARGIN = 0.6
