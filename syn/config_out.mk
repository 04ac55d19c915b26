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

# Outputs are repaired for hold with 0.3 ns more than the SDC asks, because flop to output paths
# lose about 0.25 ns of hold slack from the repair after global routing to the final extraction
# (see syn/repair_output_hold.tcl). After global routing the first run of this partition had
# m_axis_tdata at +0.21 ns. Every output has the SDC's common minimum delay.
export PRE_CTS_TCL = $(PROJ_DIR)/syn/repair_output_hold.tcl
export PRE_GLOBAL_ROUTE_TCL = $(PROJ_DIR)/syn/repair_output_hold.tcl
export OUTPUT_HOLD_EXTRA = 0.3
export OUTPUT_HOLD_KEEP =
