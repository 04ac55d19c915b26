include $(dir $(lastword $(MAKEFILE_LIST)))common.mk

export DESIGN_NAME = cb_binner_flat
export DESIGN_NICKNAME = cb_binner
export VERILOG_FILES += $(PROJ_DIR)/syn/cb_binner_flat.sv
export SYNTH_HIERARCHICAL = 0

export DIE_AREA = 0 0 1000 1000
export CORE_AREA = 20 20 980 980
export REMOVE_ABC_BUFFERS = 1
export PLACE_DENSITY = 0.65
export MACRO_PLACE_HALO = 10 10
