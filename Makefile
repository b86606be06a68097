# Eichstatt-VPU build and test targets

SHELL := /bin/bash
BUILD ?= build
TOP := ev_top
RTL_F := rtl/ev_top.f
CHK_F := rtl/ev_top_chk.f
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
JOBS ?= 4

.PHONY: all ci lint lint-verilator lint-slang elab test formal accuracy synth-fma traces clean

all: ci

ci: lint elab test

lint: lint-verilator lint-slang

lint-verilator:
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) rtl/lint.vlt -f $(RTL_F)

lint-slang:
	$(SLANG) --top $(TOP) -f $(RTL_F)

elab:
	mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/elab.log -c syn/elab.tcl

include dv/top.mk

test:
	BUILD=$(BUILD) DVTOP_BIN=$(DVTOP_BIN) python3 dv/run_tests.py dv/tests.list $(DVTOP_LIST) --jobs $(JOBS) \
	  --logdir $(BUILD)/logs

formal:
	rm -rf $(BUILD)/formal
	mkdir -p $(BUILD)/formal
	BUILD=$(abspath $(BUILD)) python3 dv/run_tests.py formal/formal.list --logdir $(BUILD)/formal-logs

accuracy:
	$(MAKE) -f dv/unit/fma/fma.mk accuracy

synth-fma:
	$(MAKE) -f syn/syn.mk synth-fma BUILD=$(BUILD)

traces:
	$(MAKE) -f dv/tests/traces.mk traces

clean:
	rm -rf $(BUILD)
