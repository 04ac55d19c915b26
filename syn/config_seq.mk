include $(dir $(lastword $(MAKEFILE_LIST)))common.mk

export DESIGN_NAME = cb_step_sequencer_flat
export DESIGN_NICKNAME = cb_step_sequencer
export VERILOG_FILES += $(PROJ_DIR)/syn/cb_step_sequencer_flat.sv
export SYNTH_HIERARCHICAL = 0

# The sequencer has 1,434 port bits, and the flow adds a buffer to most of them and hold
# buffers behind the inputs. A 420 um core sized for 60 % after synthesis reached 84 % at
# global route, so the core is 500 um.
export DIE_AREA = 0 0 540 540
export CORE_AREA = 20 20 520 520
export REMOVE_ABC_BUFFERS = 1
export PLACE_DENSITY = 0.65
