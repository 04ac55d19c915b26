include $(dir $(lastword $(MAKEFILE_LIST)))common.mk

export DESIGN_NAME = cb_binner_flat
export DESIGN_NICKNAME = cb_binner
export VERILOG_FILES += $(PROJ_DIR)/syn/cb_binner_flat.sv
export SYNTH_HIERARCHICAL = 0

# Sized for the descriptor queue in ten two-port macros (eight 64x32 and two 64x22, 0.50 mm2)
# and 0.52 mm2 of standard cells at floorplan. Until a placement script is given, the flow's
# macro placer places the macros.
export DIE_AREA = 0 0 1480 1280
export CORE_AREA = 20 20 1460 1260
export REMOVE_ABC_BUFFERS = 1
export PLACE_DENSITY = 0.65
export MACRO_PLACE_HALO = 10 10
