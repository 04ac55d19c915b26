include $(dir $(lastword $(MAKEFILE_LIST)))common.mk

export DESIGN_NAME = cb_snn
export DESIGN_NICKNAME = cb_snn_small
export VERILOG_TOP_PARAMS = NumPorts 2 ChPerPort 8 NumCores 2 CoreLanes 4
export SYNTH_HIERARCHICAL = 0
export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.6
export CORE_MARGIN = 20
