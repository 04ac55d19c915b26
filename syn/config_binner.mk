include $(dir $(lastword $(MAKEFILE_LIST)))common.mk

export DESIGN_NAME = cb_binner_flat
export DESIGN_NICKNAME = cb_binner
export VERILOG_FILES += $(PROJ_DIR)/syn/cb_binner_flat.sv
export SYNTH_HIERARCHICAL = 0

# The front end with its fourteen two-port macros (four 1024x32 sample queues, eight 64x32 and
# two 64x22 for the descriptor queue), 1.56 mm2 in all, and 0.55 mm2 of standard cells. The
# macros fill two columns 703 um wide and block Metal2 to Metal4, so every vertical route runs
# in the strip between them. On a 2080 um die the strip was 614 um wide and 74 % used after the
# clock tree, and the global router's incremental routing during the repair after global
# routing found no free path for one net (GRT-0183, heap underflow during 3D maze routing). The
# die is 300 um wider, which widens the strip to 914 um.
export DIE_AREA = 0 0 2380 1640
export CORE_AREA = 20 20 2360 1620
export REMOVE_ABC_BUFFERS = 1
export MACRO_PLACEMENT_TCL = $(PROJ_DIR)/syn/macros_binner.tcl
export MACRO_PLACE_HALO = 10 10
export PLACE_DENSITY = 0.55

# Pins on the bottom and top edges of the strip only, because the macro columns cover the side
# edges and the corners up to Metal4. The 1,839 ports do not fit there on Metal2 alone at two
# tracks apart, so Metal4 takes pins as well.
export IO_PLACER_V = Metal2 Metal4
export PLACE_PINS_ARGS = -exclude left:* -exclude right:* -exclude bottom:0-745 \
  -exclude bottom:1635-2380 -exclude top:0-745 -exclude top:1635-2380

# The first finished run missed hold at the fast corner by 0.085 ns at macro data pins and by
# 0.04 ns at outputs such as lane_data, after the routed tree and wires took about 0.28 ns from
# the 0.2 ns margin of the clock tree stage. Hold is repaired to 0.45 ns, as in the lane, with
# the buffer limit raised for the delay cells of the short flop to flop paths.
export HOLD_SLACK_MARGIN = 0.45

# Outputs are repaired for hold with 0.3 ns more than the SDC asks, because flop to output paths
# lose about 0.25 ns of hold slack from the repair after global routing to the final extraction
# (see syn/repair_output_hold.tcl). The outputs with an earliest change of their own keep it.
export PRE_CTS_TCL = $(PROJ_DIR)/syn/repair_output_hold.tcl
export PRE_GLOBAL_ROUTE_TCL = $(PROJ_DIR)/syn/repair_output_hold.tcl
export OUTPUT_HOLD_EXTRA = 0.3
export OUTPUT_HOLD_KEEP = cfg_ws_accept win_opened win_refused release_miss pool_stall

# The second run met hold at both corners but missed setup at the slow corner by 0.22 ns, from
# eos through four hold delay cells (2.9 ns) to the window timer's t_last_q. As in the lane, the
# hold repair keeps 0.6 ns of setup slack.
export SETUP_SLACK_MARGIN = 0.6
