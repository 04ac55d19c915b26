include $(dir $(lastword $(MAKEFILE_LIST)))common.mk

export DESIGN_NAME = cb_hit_ingest_flat
export DESIGN_NICKNAME = cb_hit_ingest
export VERILOG_FILES += $(PROJ_DIR)/syn/cb_hit_ingest_flat.sv
export SYNTH_HIERARCHICAL = 0

# Sized for 47 % utilization at floorplan, which placement buffers take to about 57 %
export DIE_AREA = 0 0 670 670
export CORE_AREA = 20 20 650 650
export REMOVE_ABC_BUFFERS = 1
export PLACE_DENSITY = 0.65
