# Step sequencer unit testbench at full size and at the small formal configuration.
ROOT  := $(abspath ../../..)
BUILD := $(ROOT)/build/seq
SEED  ?= 1

SOURCES := \
	$(ROOT)/rtl/pkg/cb_pkg.sv \
	$(ROOT)/rtl/if/cb_cfg_if.sv \
	$(ROOT)/rtl/if/cb_desc_if.sv \
	$(ROOT)/rtl/if/cb_pool_rd_if.sv \
	$(ROOT)/rtl/if/cb_evbus_if.sv \
	$(ROOT)/rtl/if/cb_readout_if.sv \
	$(ROOT)/rtl/if/cb_stat_if.sv \
	$(ROOT)/rtl/seq/cb_lane_merge.sv \
	$(ROOT)/rtl/seq/cb_spike_router.sv \
	$(ROOT)/rtl/seq/cb_step_sequencer.sv \
	$(ROOT)/rtl/sva/cb_seq_chk.sv \
	cb_seq_tb.sv

VFLAGS := --binary --timing --assert -Wno-fatal --x-assign unique --x-initial unique \
	--top-module cb_seq_tb -j 2
RUNFLAGS := +verilator+error+limit+1000 +verilator+rand+reset+2 +verilator+seed+$(SEED)

SMALL := -GNumPorts=2 -GChPerPort=8 -GNumCores=2 -GCoreLanes=4

# COVERAGE
include $(ROOT)/dv/unit/coverage.mk

.PHONY: test lint clean

test: $(BUILD)/full/cb_seq_tb $(BUILD)/small/cb_seq_tb
	@$(BUILD)/full/cb_seq_tb $(RUNFLAGS) $(call COV_RUN,full) +seed=$(SEED) > $(BUILD)/full.log 2>&1; \
	$(BUILD)/small/cb_seq_tb $(RUNFLAGS) $(call COV_RUN,small) +seed=$(SEED) > $(BUILD)/small.log 2>&1; \
	grep -E '^(seed|PASS|FAIL|  |measured)|%Error' $(BUILD)/full.log | sed 's/^/full  /'; \
	grep -E '^(seed|PASS|FAIL|  |measured)|%Error' $(BUILD)/small.log | sed 's/^/small /'; \
	cat $(BUILD)/full.log $(BUILD)/small.log | awk ' \
	  /^[0-9]+ passed, [0-9]+ failed$$/ { p += $$1; f += $$3; runs++ } \
	  END { if (runs != 2) f++; printf "%d passed, %d failed\n", p, f; exit (f != 0) }'

$(BUILD):
	mkdir -p $@

$(BUILD)/full/cb_seq_tb: $(SOURCES) | $(BUILD)
	verilator $(VFLAGS) --Mdir $(BUILD)/full -o cb_seq_tb $(SOURCES) > $(BUILD)/full_build.log 2>&1 \
	  || (cat $(BUILD)/full_build.log; false)

$(BUILD)/small/cb_seq_tb: $(SOURCES) | $(BUILD)
	verilator $(VFLAGS) $(SMALL) --Mdir $(BUILD)/small -o cb_seq_tb $(SOURCES) \
	  > $(BUILD)/small_build.log 2>&1 || (cat $(BUILD)/small_build.log; false)

# Unit lint through the layout wrapper, which leaves interface members unused, so only this
# unit's files and the wrapper count
lint: | $(BUILD)
	@for cfg in "" "$(SMALL)"; do \
	  verilator --lint-only -Wall $(filter-out cb_seq_tb.sv,$(SOURCES)) $(ROOT)/syn/cb_step_sequencer_flat.sv \
	    --top-module cb_step_sequencer_flat $$cfg 2>&1 | grep -A3 -E '^%(Warning|Error)[^:]*: [^ ]*(rtl/(seq|sva)|syn)/'; \
	done | tee $(BUILD)/lint.log; test ! -s $(BUILD)/lint.log

clean:
	rm -rf $(BUILD)
