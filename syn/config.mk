include $(dir $(lastword $(MAKEFILE_LIST)))common.mk

export DESIGN_NAME = cb_snn
export DESIGN_NICKNAME = cb_snn
export SYNTH_HIERARCHICAL ?= 0
