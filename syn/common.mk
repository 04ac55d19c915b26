# Settings shared by every flow configuration
SYN_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
PROJ_DIR := $(abspath $(SYN_DIR)/..)

include $(SYN_DIR)/srams.mk

SRAM_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram

export PLATFORM = ihp-sg13g2
export VERILOG_FILES = $(addprefix $(PROJ_DIR)/,$(shell cat $(PROJ_DIR)/rtl/cb_snn.f))
export VERILOG_DEFINES = -DCB_IHP_MACROS
export SDC_FILE = $(PROJ_DIR)/syn/constraint.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export CORNERS = slow fast
export HOLD_SLACK_MARGIN = 0.2

# SRAM MACROS
export ADDITIONAL_LEFS = $(foreach m,$(SRAMS),$(SRAM_DIR)/lef/$(m).lef)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(SRAMS),$(SRAM_DIR)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(SRAMS),$(SRAM_DIR)/lib/$(m)_fast_1p32V_m55C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach m,$(SRAMS),$(SRAM_DIR)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_GDS = $(foreach m,$(SRAMS),$(SRAM_DIR)/gds/$(m).gds)

# LAYOUT
export PDN_TCL = $(PROJ_DIR)/syn/pdn.tcl
export FASTROUTE_TCL = $(PROJ_DIR)/syn/fastroute.tcl
export POST_FINAL_REPORT_TCL = $(PROJ_DIR)/syn/corner_slack.tcl
