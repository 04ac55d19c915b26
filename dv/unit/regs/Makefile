ROOT  := $(abspath ../../..)
BUILD := $(ROOT)/build/regs
JOBS ?= 4

SRCS := $(ROOT)/rtl/pkg/cb_pkg.sv \
	$(ROOT)/rtl/if/cb_apb_if.sv \
	$(ROOT)/rtl/if/cb_cfg_if.sv \
	$(ROOT)/rtl/if/cb_tbl_if.sv \
	$(ROOT)/rtl/if/cb_stat_if.sv \
	$(ROOT)/rtl/mem/cb_ram_ff.sv \
	$(ROOT)/rtl/regs/cb_regs_pkg.sv \
	$(ROOT)/rtl/regs/cb_apb_sub.sv \
	$(ROOT)/rtl/regs/cb_param_queue.sv \
	$(ROOT)/rtl/regs/cb_counters.sv \
	$(ROOT)/rtl/regs/cb_table_access.sv \
	$(ROOT)/rtl/regs/cb_reg_store.sv \
	$(ROOT)/rtl/regs/cb_regs.sv \
	$(ROOT)/rtl/sva/cb_regs_chk.sv \
	tb_cb_regs.sv

VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	--top-module tb_cb_regs -j $(JOBS)

SMALL := -GNumPorts=2 -GChPerPort=8 -GNumCores=2 -GCoreLanes=4

# COVERAGE
include $(ROOT)/dv/unit/coverage.mk

.PHONY: all full small
all: full small

# The run fails unless the testbench's summary reports no failure
full:
	mkdir -p $(BUILD)
	verilator $(VFLAGS) --Mdir $(BUILD)/full $(SRCS)
	$(BUILD)/full/Vtb_cb_regs $(call COV_RUN,full) | tee $(BUILD)/full.log
	grep -q '^[0-9]* passed, 0 failed$$' $(BUILD)/full.log

small:
	mkdir -p $(BUILD)
	verilator $(VFLAGS) $(SMALL) --Mdir $(BUILD)/small $(SRCS)
	$(BUILD)/small/Vtb_cb_regs $(call COV_RUN,small) | tee $(BUILD)/small.log
	grep -q '^[0-9]* passed, 0 failed$$' $(BUILD)/small.log
