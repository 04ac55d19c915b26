ROOT := $(abspath ../../..)
BUILD := $(ROOT)/build/out
SEED ?= 1

RTL := \
  rtl/pkg/cb_pkg.sv \
  rtl/if/cb_readout_if.sv \
  rtl/if/cb_decision_if.sv \
  rtl/if/cb_cfg_if.sv \
  rtl/if/cb_stat_if.sv \
  rtl/if/cb_timer_if.sv \
  rtl/if/cb_axis_if.sv \
  rtl/mem/cb_ram_ff.sv \
  rtl/out/cb_argmax.sv \
  rtl/out/cb_trigger_queue.sv \
  rtl/out/cb_record_fifo.sv \
  rtl/out/cb_readout.sv \
  rtl/out/cb_trigger_out.sv \
  rtl/sva/cb_out_chk.sv \
  rtl/sva/cb_readout_chk.sv

TB := dv/unit/out/cb_out_tb.sv

# The run takes a second, so the C++ is built without optimization to keep the build short.
# Registers start from random values, so the reset must clear every control bit.
VFLAGS := --binary --timing --assert -Wno-fatal -Wall --top-module cb_out_tb -j 4 \
  --x-assign unique --x-initial unique \
  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

full_PARAMS := -GCoreLanes=16 -GNumCores=8
small_PARAMS := -GCoreLanes=4 -GNumCores=2

# COVERAGE
include $(ROOT)/dv/unit/coverage.mk

.PHONY: test run-full run-small

test: run-full run-small

# A failing assertion stops the run before the summary line, so the target fails.
run-full run-small: run-%: $(BUILD)/%/Vcb_out_tb
	cd $(BUILD)/$* && ./Vcb_out_tb $(call COV_RUN,$*) +seed=$(SEED) +verilator+seed+$(SEED) +verilator+rand+reset+2 +verilator+quiet > run.log 2>&1; \
	  grep -E '^(PASS|FAIL|ERROR|%)' run.log; tail -n 1 run.log
	@tail -n 1 $(BUILD)/$*/run.log | grep -q '^[0-9]* passed, 0 failed$$'

$(BUILD)/%/Vcb_out_tb: $(addprefix $(ROOT)/,$(RTL) $(TB)) cb_out.vlt
	mkdir -p $(BUILD)/$*
	cd $(ROOT) && verilator $(VFLAGS) $($*_PARAMS) --Mdir $(BUILD)/$* dv/unit/out/cb_out.vlt $(RTL) $(TB) \
	  > $(BUILD)/$*/build.log 2>&1 || (cat $(BUILD)/$*/build.log; false)
	@grep -E '^%Warning' $(BUILD)/$*/build.log || true
