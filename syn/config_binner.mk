include $(dir $(lastword $(MAKEFILE_LIST)))common.mk

export DESIGN_NAME = cb_binner_flat
export DESIGN_NICKNAME = cb_binner
export VERILOG_FILES += $(PROJ_DIR)/syn/cb_binner_flat.sv
export SYNTH_HIERARCHICAL = 0

# The front end with its fourteen two-port macros (four 1024x32 sample queues, eight 64x32 and
# two 64x22 for the descriptor queue), 1.56 mm2 in all. At floorplan the 0.55 mm2 of standard
# cells fill 46 % of the core outside the macros and their halos, and 73 % of the core is used.
export DIE_AREA = 0 0 1680 1805
export CORE_AREA = 20 20 1660 1785
export REMOVE_ABC_BUFFERS = 1
export MACRO_PLACEMENT_TCL = $(PROJ_DIR)/syn/macros_binner.tcl
export MACRO_PLACE_HALO = 10 10
export PLACE_DENSITY = 0.65

# The macro columns fill the left and right core edges
export PLACE_PINS_ARGS = -exclude left:* -exclude right:*
