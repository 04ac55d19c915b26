include $(dir $(lastword $(MAKEFILE_LIST)))common.mk

export DESIGN_NAME = cb_readout_out_flat
export DESIGN_NICKNAME = cb_readout_out
export VERILOG_FILES += $(PROJ_DIR)/syn/cb_readout_out_flat.sv
export SYNTH_HIERARCHICAL = 0

# The die is sized for about 47 % utilization once the synthesis buffers are removed,
# because placement adds port and fanout buffers that took the first run from 63 % to 77 %.
export DIE_AREA = 0 0 780 780
export CORE_AREA = 20 20 760 760
export REMOVE_ABC_BUFFERS = 1
export PLACE_DENSITY = 0.65
