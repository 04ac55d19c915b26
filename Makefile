SHELL := /bin/bash
export TMPDIR ?= /tmp

BUILD ?= build
RTL_F := rtl/cb_snn.f
SVA_F := rtl/cb_snn_sva.f
RTL_SRC := $(shell cat $(RTL_F))
SVA_SRC := $(shell cat $(SVA_F))
SMALL := -GNumPorts=2 -GChPerPort=8 -GNumCores=2 -GCoreLanes=4
JOBS ?= $(shell nproc)

.PHONY: all lint elab test test-unit test-model test-top coverage formal mutants synth sta pnr quant clean

all: lint elab test

# LINT
lint:
	verilator --lint-only -Wall rtl/cb_snn.vlt --top-module cb_snn -f $(RTL_F) -f $(SVA_F)
	verilator --lint-only -Wall rtl/cb_snn.vlt --top-module cb_snn $(SMALL) -f $(RTL_F) -f $(SVA_F)
	slang -q --top cb_snn -f $(RTL_F) -f $(SVA_F)
	slang -q --top cb_snn $(SMALL) -f $(RTL_F) -f $(SVA_F)
	verible-verilog-lint --rules_config=.rules.verible_lint $(RTL_SRC) $(SVA_SRC)

# ELABORATION
elab:
	@mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/full.log -c syn/elab.tcl
	yosys -q -l $(BUILD)/elab/small.log -c syn/elab_small.tcl

# TESTS
test: test-model test-unit test-top

test-model:
	python3 -m pytest -q dv/model

test-unit:
	python3 dv/run_unit.py --build $(BUILD)/unit -j 2

test-top:
	python3 dv/run_top.py --build $(BUILD)/tb
	python3 dv/run_top.py --build $(BUILD)/tb --small

quant:
	python3 dv/model/cb_quant_check.py

# COVERAGE AND MUTANTS
coverage:
	python3 dv/run_coverage.py --build $(BUILD)/cov

mutants:
	python3 dv/mutants/run_mutants.py --build $(BUILD)/mut

# FORMAL
formal:
	python3 dv/formal/run_formal.py --build $(BUILD)/formal

# SYNTHESIS AND LAYOUT
synth:
	@mkdir -p $(BUILD)/synth
	$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  WORK_HOME=$(CURDIR)/$(BUILD)/synth NUM_CORES=$(JOBS) synth

sta:
	NETLIST=$(BUILD)/synth/results/ihp-sg13g2/cb_snn/base/1_2_yosys.v SDC=syn/constraint.sdc \
	  sta -no_init -exit syn/sta.tcl | tee $(BUILD)/synth/sta.log

pnr:
	@mkdir -p $(BUILD)/pnr
	$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config_pnr.mk \
	  WORK_HOME=$(CURDIR)/$(BUILD)/pnr NUM_CORES=$(JOBS)

clean:
	rm -rf $(BUILD)
