# The readout core hosts layer 1 and the readout (320 rows), so it has the same 512-row macros
# as core 0 and takes core 0's floorplan and settings
include $(dir $(lastword $(MAKEFILE_LIST)))config_core.mk

export DESIGN_NAME = cb_core_ro_flat
export DESIGN_NICKNAME = cb_core_ro
export VERILOG_FILES := $(filter-out %/cb_core_slice_flat.sv,$(VERILOG_FILES)) \
  $(PROJ_DIR)/syn/cb_core_ro_flat.sv
