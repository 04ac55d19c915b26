include $(dir $(lastword $(MAKEFILE_LIST)))common.mk

export DESIGN_NAME = cb_snn
export DESIGN_NICKNAME = cb_snn
# Hierarchical, because flat technology mapping of the whole block had not finished after
# 30 minutes, and the kept hierarchy gives the area of every unit
export SYNTH_HIERARCHICAL ?= 1
