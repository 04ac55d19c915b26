SHELL := /bin/bash
export TMPDIR ?= /tmp

BUILD ?= build
RTL_F := rtl/cb_snn.f
SVA_F := rtl/cb_snn_sva.f
RTL_SRC := $(shell cat $(RTL_F))
SVA_SRC := $(shell cat $(SVA_F))
FLAT_SRC := $(wildcard syn/cb_*_flat.sv)
SMALL := -GNumPorts=2 -GChPerPort=8 -GNumCores=2 -GCoreLanes=4
JOBS ?= $(shell nproc)
COV := $(BUILD)/cov

.PHONY: all lint elab test test-unit test-model test-top coverage formal mutants synth sta pnr \
  pnr-report area gls quant clean

all: lint elab test

# LINT
# The layout wrappers leave interface members of their unit unused, so only their own lines count
lint:
	verilator --lint-only -Wall rtl/cb_snn.vlt --top-module cb_snn -f $(RTL_F) -f $(SVA_F)
	verilator --lint-only -Wall rtl/cb_snn.vlt --top-module cb_snn $(SMALL) -f $(RTL_F) -f $(SVA_F)
	slang -q --top cb_snn -f $(RTL_F) -f $(SVA_F)
	slang -q --top cb_snn $(SMALL) -f $(RTL_F) -f $(SVA_F)
	verible-verilog-lint --rules_config=.rules.verible_lint $(RTL_SRC) $(SVA_SRC) $(FLAT_SRC)
	@mkdir -p $(BUILD)
	@for top in $(basename $(notdir $(FLAT_SRC))); do \
	  verilator --lint-only -Wall -Wno-fatal rtl/cb_snn.vlt -f $(RTL_F) syn/$$top.sv \
	    --top-module $$top 2>&1 | grep -A3 -E '^%(Error|Warning[^:]*: syn/)'; \
	done | tee $(BUILD)/lint-flat.log; test ! -s $(BUILD)/lint-flat.log
	python3 syn/crossing.py connections --dir $(BUILD)/budgets \
	  --connections $(BUILD)/budgets/connections.txt

# ELABORATION
elab:
	@mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/full.log -c syn/elab.tcl
	yosys -q -l $(BUILD)/elab/small.log -c syn/elab_small.tcl

# TESTS
# Every test runs once, with coverage and the bound checkers, and leaves its data for make coverage
test: test-model test-unit test-top

test-model:
	python3 -m pytest -q -p no:cacheprovider dv/model

test-unit:
	python3 dv/run_unit.py --build $(COV)/unit_logs --coverage $(COV)/unit -j $(JOBS)

test-top:
	python3 dv/run_top.py --both --coverage --build $(COV)/top -j $(JOBS)

quant:
	python3 dv/model/cb_quant_check.py

# COVERAGE AND MUTANTS
coverage:
	python3 dv/run_coverage.py --build $(COV)

mutants:
	python3 dv/mutants/run_mutants.py --build $(BUILD)/mut --jobs $(JOBS)

# FORMAL
formal:
	python3 dv/formal/run_formal.py --build $(BUILD)/formal --jobs $(JOBS)

# SYNTHESIS AND LAYOUT
FLOW_JOBS ?= 4
SYNTH_WORK ?= $(CURDIR)/$(BUILD)/synth
SYNTH_OUT := $(SYNTH_WORK)/results/ihp-sg13g2/cb_snn/base
STA_OUT ?= $(BUILD)/sta
PNR_DESIGNS := $(shell awk '!/^\#/ && NF {print $$1}' syn/units.txt)
include syn/srams.mk

synth:
	@mkdir -p $(SYNTH_WORK)
	$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  WORK_HOME=$(SYNTH_WORK) NUM_CORES=$(FLOW_JOBS) synth

sta:
	@mkdir -p $(STA_OUT)
	set -o pipefail; NETLIST=$(SYNTH_OUT)/1_2_yosys.v SDC=syn/constraint.sdc STA_OUT=$(STA_OUT) \
	  sta -no_init -exit syn/sta.tcl 2>&1 | tee $(STA_OUT)/sta.log

pnr: $(addprefix pnr-,$(PNR_DESIGNS))
	python3 syn/flow_report.py layout $(addprefix $(BUILD)/pnr/,$(PNR_DESIGNS))
	$(MAKE) crossing LAYOUTS="$(foreach d,$(PNR_DESIGNS),$(d)=$(CURDIR)/$(BUILD)/pnr/$(d))"

pnr-%:
	@mkdir -p $(BUILD)/pnr/$*
	$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config_$*.mk \
	  WORK_HOME=$(CURDIR)/$(BUILD)/pnr/$* NUM_CORES=$(FLOW_JOBS)

# GATE-LEVEL SIMULATION
GLS_SIZE ?= small
# At the small size reset_mid_traffic rejects its few hits, so a random run with resets carries
# hits through to records as well
GLS_TEST ?= reset_mid_traffic random_traffic_reset
ifeq ($(GLS_SIZE),full)
GLS_NETLIST ?= $(SYNTH_OUT)/1_2_yosys.v
GLS_FLAGS :=
else
GLS_NETLIST ?= $(CURDIR)/$(BUILD)/pnr/small/results/ihp-sg13g2/cb_snn_small/base/1_2_yosys.v
GLS_FLAGS := --small
endif

gls:
	@test -f $(GLS_NETLIST) || $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/config_small.mk WORK_HOME=$(CURDIR)/$(BUILD)/pnr/small \
	  NUM_CORES=$(FLOW_JOBS) synth
	python3 dv/gls/run_gls.py --netlist $(GLS_NETLIST) $(GLS_FLAGS) $(addprefix -t ,$(GLS_TEST)) \
	  --build $(BUILD)/gls

pnr-report:
	python3 syn/flow_report.py layout $(addprefix $(BUILD)/pnr/,$(PNR_DESIGNS))

# CROSSING PATHS AFTER LAYOUT
# LAYOUTS lists finished layouts as <partition>=<flow work directory>, and PORT_DELAYS_<partition>
# adds port delays to one of them. The connections come from the RTL, and every partition is
# timed in its own OpenSTA run, one at a time.
LAYOUTS ?=
CROSSING_OUT ?= $(BUILD)/crossing

.PHONY: crossing
crossing:
	@rm -rf $(CROSSING_OUT) && mkdir -p $(CROSSING_OUT)
	python3 syn/crossing.py connections --dir $(CROSSING_OUT)/elab \
	  --connections $(CROSSING_OUT)/connections.txt
	@for entry in $(LAYOUTS); do \
	  key=$${entry%%=*}; dir=$${entry#*=}; out=$(CROSSING_OUT)/$$key; \
	  spefs=($$dir/results/ihp-sg13g2/*/base/6_final.spef); \
	  if [[ " $(PNR_DESIGNS) " != *" $$key "* ]]; then \
	    echo "missing {no partition $$key in syn/units.txt}" > $$out.txt; \
	  elif [ $${#spefs[@]} -ne 1 ] || [ ! -f "$${spefs[0]}" ] || \
	    [ ! -f "$${spefs[0]%.spef}.v" ]; then \
	    echo "missing {no single 6_final.spef with its 6_final.v under $$dir/results}" > $$out.txt; \
	  else \
	    echo "timing $$key from $$dir"; delays=PORT_DELAYS_$$key; \
	    PARTITION=$$key PORT_TIMES=$$out.txt CONNECTIONS=$(CROSSING_OUT)/connections.txt \
	      PORT_DELAYS="$${!delays}" SDC=syn/constraint.sdc SPEF=$${spefs[0]} \
	      NETLIST=$${spefs[0]%.spef}.v \
	      STA_TOP=$$(awk '$$2 == "DESIGN_NAME" {print $$4}' syn/config_$$key.mk) \
	      sta -no_init -exit syn/port_paths.tcl > $$out.log 2>&1 || echo "timing of $$key failed"; \
	  fi; \
	done
	set -o pipefail; python3 syn/crossing.py report --connections $(CROSSING_OUT)/connections.txt \
	  --dir $(CROSSING_OUT) --given "$(foreach e,$(LAYOUTS),$(firstword $(subst =, ,$(e))))" \
	  | tee $(CROSSING_OUT)/crossing.txt

area:
	python3 syn/flow_report.py area $(SYNTH_WORK)/reports/ihp-sg13g2/cb_snn/base/synth_stat.txt

clean:
	rm -rf $(BUILD)
