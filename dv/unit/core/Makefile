ROOT  := $(abspath ../../..)
BUILD := $(ROOT)/build/core
SEED  ?= 1

VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --top-module tb_core \
          --x-assign unique --x-initial unique -O2 -j 2

# COVERAGE
# With COV_DIR set, the build takes line and user coverage and each size writes its own file.
# The instrumented C++ is compiled without optimization, because its compile time dominates.
ifdef COV_DIR
BUILD := $(COV_DIR)
VFLAGS += --coverage-line --coverage-user -j 2 -CFLAGS -O0 \
	-MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
COV_RUN = +verilator+coverage+file+$(BUILD)/$(1).dat
endif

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
