include $(dir $(lastword $(MAKEFILE_LIST)))common.mk

export DESIGN_NAME = cb_readout_out_flat
export DESIGN_NICKNAME = cb_readout_out
export VERILOG_FILES += $(PROJ_DIR)/syn/cb_readout_out_flat.sv
export SYNTH_HIERARCHICAL = 0

# The die is sized for about 60 % utilization once the synthesis buffers are removed.
export DIE_AREA = 0 0 680 680
export CORE_AREA = 20 20 660 660
export REMOVE_ABC_BUFFERS = 1
export PLACE_DENSITY = 0.65
