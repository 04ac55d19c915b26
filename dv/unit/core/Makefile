ROOT  := $(abspath ../../..)
BUILD := $(ROOT)/build/core
SEED  ?= 1

VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --top-module tb_core \
          --x-assign unique --x-initial unique -O2 -j 2

# COVERAGE
include $(ROOT)/dv/unit/coverage.mk

.PHONY: all full small clean

all: full small

full small: %:
	mkdir -p $(BUILD)
	cd $(ROOT) && verilator $(VFLAGS) $(if $(filter small,$@),-DCB_SMALL) \
	    --Mdir $(BUILD)/$@ -f dv/unit/core/files.f > $(BUILD)/$@.build.log 2>&1 \
	    || (cat $(BUILD)/$@.build.log; exit 1)
	$(BUILD)/$@/Vtb_core $(call COV_RUN,$@) +seed=$(SEED) +verilator+rand+reset+2 +verilator+seed+$(SEED) \
	    | tee $(BUILD)/$@.log | tail -n 40
	@grep -q "^[0-9]* passed, 0 failed$$" $(BUILD)/$@.log

clean:
	rm -rf $(BUILD)/full $(BUILD)/small
