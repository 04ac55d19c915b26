include $(dir $(lastword $(MAKEFILE_LIST)))common.mk

export DESIGN_NAME = cb_hit_port_flat
export DESIGN_NICKNAME = cb_hit_port
export VERILOG_FILES += $(PROJ_DIR)/syn/cb_hit_port_flat.sv
export SYNTH_HIERARCHICAL = 0

# The die is sized for about 60 % utilization once the synthesis buffers are removed; at
# 76 % detailed routing started with over 50,000 Metal2 violations.
export DIE_AREA = 0 0 1580 1580
export CORE_AREA = 20 20 1560 1560
export REMOVE_ABC_BUFFERS = 1
export PLACE_DENSITY = 0.65
