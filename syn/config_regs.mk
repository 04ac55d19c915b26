include $(dir $(lastword $(MAKEFILE_LIST)))common.mk

export DESIGN_NAME = cb_regs_flat
export DESIGN_NICKNAME = cb_regs
export VERILOG_FILES += $(PROJ_DIR)/syn/cb_regs_flat.sv
export SYNTH_HIERARCHICAL = 0

# The die is sized for about 60 % utilization once the synthesis buffers are removed.
export DIE_AREA = 0 0 980 980
export CORE_AREA = 20 20 960 960
export REMOVE_ABC_BUFFERS = 1
export PLACE_DENSITY = 0.65
