include $(dir $(lastword $(MAKEFILE_LIST)))common.mk

export DESIGN_NAME = cb_regs_flat
export DESIGN_NICKNAME = cb_regs
export VERILOG_FILES += $(PROJ_DIR)/syn/cb_regs_flat.sv
export SYNTH_HIERARCHICAL = 0

# The die is sized for about 47 % utilization once the synthesis buffers are removed,
# because placement adds port and fanout buffers that took the first run from 63 % to 77 %.
export DIE_AREA = 0 0 1140 1140
export CORE_AREA = 20 20 1120 1120
export REMOVE_ABC_BUFFERS = 1
export PLACE_DENSITY = 0.65
