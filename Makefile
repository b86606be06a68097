# Eichstatt-VPU build and test targets

SHELL := /bin/bash
BUILD ?= build
TOP := ev_top
RTL_F := rtl/ev_top.f
CHK_F := rtl/ev_top_chk.f
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
JOBS ?= 2

# make ci runs the unit and top-level tests on instrumented testbenches and ends with the
# coverage report, so every test runs once and a failed report fails the run.
# CI_COVERAGE=0 runs the same tests on plain testbenches and leaves the report out.
CI_COVERAGE ?= 1

# make coverage, and make ci with coverage, build every testbench with line coverage. The
# switch is set here, before dv/coverage.mk reads it, because a plain COVERAGE=0 in this make
# would mark every instrumented testbench as stale and rebuild it under the tests.
ifneq ($(filter coverage,$(MAKECMDGOALS)),)
COVERAGE ?= 1
endif
ifneq ($(and $(filter 1,$(CI_COVERAGE)),$(filter ci all,$(or $(MAKECMDGOALS),all))),)
COVERAGE ?= 1
endif

# Verilator's runtime objects and every unchanged model file are compiled once
# and then taken from ccache, by the unit builds and the mutant copies alike
ifneq ($(shell command -v ccache),)
export OBJCACHE := ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_NOHASHDIR := 1
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
endif

.PHONY: all ci lint lint-format lint-verilator lint-slang lint-verilator-chk lint-slang-chk elab elab-top elab-top_nets elab-stubs test coverage docs formal accuracy synth \
  synth-fma synth-ialu synth-cvt synth-fdiv synth-perm synth-lane synth-lsu traces \
  clean

all: ci

# Lint, elaboration, the tests and the mutants in one run, with one summary line. The
# top-level build and tests, the mutants, the unit tests and the checks are four chains side
# by side, so the top-level tests wait only for their own build. The mutant chain is the
# longest, so it is queued second and starts beside the top-level build. With CI_COVERAGE=1 the tests
# run on instrumented testbenches, and the coverage report runs once every chain has ended.
COV_ENV = COVERAGE=1 DVTOP_COVDIR=$(abspath $(BUILD))/coverage
TEST_CHAINS = dv/tests/top_build.list $(DVTOP_LIST) + dv/tests.list
CI_ENV = $(if $(filter 1,$(CI_COVERAGE)),$(COV_ENV))
CI_REPORT = $(if $(filter 1,$(CI_COVERAGE)),= dv/coverage.list)

ci:
	rm -rf $(BUILD)/coverage
	mkdir -p $(BUILD)/coverage
	$(CI_ENV) BUILD=$(BUILD) JOBS=$(JOBS) DVTOP_BIN=$(DVTOP_BIN) python3 dv/run_tests.py \
	  dv/tests/top_build.list $(DVTOP_LIST) + dv/mutants/ci.list + dv/tests.list + dv/ci.list \
	  $(CI_REPORT) --jobs $(JOBS) \
	  --logdir $(BUILD)/logs

lint: lint-format lint-verilator lint-slang lint-verilator-chk lint-slang-chk
	@echo "lint: PASS"

# Every RTL file, the checkers included, must already be in the style of rtl/verible.flags.
# --verify exits 0 on a file it cannot parse, so any message fails the check as well.
VERIBLE_FORMAT ?= verible-verilog-format
RTL_SV = $(sort $(shell find rtl -name '*.sv'))

lint-format:
	@command -v $(VERIBLE_FORMAT) > /dev/null || { echo "lint-format: $(VERIBLE_FORMAT) not found"; exit 1; }
	@test -n "$(RTL_SV)" || { echo "lint-format: no RTL files found"; exit 1; }
	@failed=0; \
	for file in $(RTL_SV); do \
	  out=$$($(VERIBLE_FORMAT) --flagfile=rtl/verible.flags --verify $$file 2>&1) && test -z "$$out" || \
	    { echo "$${out:-$$file: $(VERIBLE_FORMAT) failed}"; failed=$$((failed + 1)); }; \
	done; \
	test $$failed -eq 0 || { echo "lint-format: $$failed of $(words $(RTL_SV)) files fail"; exit 1; }
	@echo "lint-format: $(words $(RTL_SV)) files in the style of rtl/verible.flags"

lint-verilator:
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) rtl/lint.vlt -f $(RTL_F)

lint-slang:
	$(SLANG) --top $(TOP) -f $(RTL_F)

# the design with its bound checkers, as the testbenches build it
lint-verilator-chk:
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) rtl/lint.vlt rtl/lint_chk.vlt \
	  -f $(RTL_F) -f $(CHK_F)

lint-slang-chk:
	$(SLANG) --top $(TOP) -f $(RTL_F) -f $(CHK_F)

# Elaboration in parts that run side by side: every unit on its own (syn/elab.tcl), each lane
# with its own LANE, and then the nets and loops between the units (syn/elab_top.tcl), which
# reads ev_top over stubs of the units and the port arcs the unit parts wrote. The longest
# parts come first. LANE picks the slices of the shared buses that a lane drives and reads
# and, in ev_xchg_sel, the words a narrowing micro-op takes, so it changes the wiring and
# every lane is elaborated with its own value.
PYTHON ?= python3
ELAB_UNITS := ev_seq ev_sb ev_cmt ev_perm ev_red ev_lsu ev_lane ev_v0_bcast ev_lane_join \
  ev_lane_mask_join
ELAB_UNIT_PARTS := ev_lsu lane0 lane1 lane2 lane3 ev_red ev_sb ev_perm ev_seq ev_cmt \
  ev_v0_bcast ev_lane_join ev_lane_mask_join
ELAB_PARTS := top_nets $(ELAB_UNIT_PARTS) top
ELAB_PARAMS_ev_seq := MASK_CREDITS=ev_perm_pkg::MASK_CREDITS
ELAB_PARAMS_ev_sb := FMA_FIXED_WR=1
ELAB_JOBS ?= $(JOBS)

elab:
	rm -rf $(BUILD)/elab
	mkdir -p $(BUILD)/elab
	$(MAKE) --no-print-directory -k -j $(ELAB_JOBS) $(addprefix elab-,$(ELAB_PARTS))
	@echo "elab: PASS"

elab-stubs:
	mkdir -p $(BUILD)/elab/arcs
	$(PYTHON) syn/elab_stubs.py --list $(RTL_F) --out $(BUILD)/elab/stubs $(ELAB_UNITS)

# The nets of ev_top are checked on their own as well, so that they are reported
# when a unit part fails and the loops across units cannot be looked for
elab-top_nets: elab-stubs
	ELAB_DIR=$(BUILD)/elab ELAB_UNITS="$(ELAB_UNITS)" ELAB_NETS_ONLY=1 $(YOSYS) -q -l $(BUILD)/elab/top_nets.log \
	  -c syn/elab_top.tcl > $(BUILD)/elab/top_nets.out 2>&1 || { tail -20 $(BUILD)/elab/top_nets.out; exit 1; }

elab-top: $(addprefix elab-,$(ELAB_UNIT_PARTS))
	ELAB_DIR=$(BUILD)/elab ELAB_UNITS="$(ELAB_UNITS)" $(YOSYS) -q -l $(BUILD)/elab/top.log \
	  -c syn/elab_top.tcl > $(BUILD)/elab/top.out 2>&1 || { tail -20 $(BUILD)/elab/top.out; exit 1; }

elab-lane%: elab-stubs
	ELAB_DIR=$(BUILD)/elab ELAB_TOP=ev_lane ELAB_PARAMS="LANE=$*" $(YOSYS) -q -l $(BUILD)/elab/lane$*.log \
	  -c syn/elab.tcl > $(BUILD)/elab/lane$*.out 2>&1 || { tail -20 $(BUILD)/elab/lane$*.out; exit 1; }

elab-ev_%: elab-stubs
	ELAB_DIR=$(BUILD)/elab ELAB_TOP=ev_$* ELAB_PARAMS="$(ELAB_PARAMS_ev_$*)" $(YOSYS) -q -l $(BUILD)/elab/ev_$*.log \
	  -c syn/elab.tcl > $(BUILD)/elab/ev_$*.out 2>&1 || { tail -20 $(BUILD)/elab/ev_$*.out; exit 1; }

include dv/top.mk
include dv/mutants/mutants.mk
include syn/syn.mk

test:
	BUILD=$(BUILD) JOBS=$(JOBS) DVTOP_BIN=$(DVTOP_BIN) python3 dv/run_tests.py $(TEST_CHAINS) \
	  --jobs $(JOBS) --logdir $(BUILD)/logs

# The tests of make test on testbenches built with --coverage-line, then the report, which
# fails below 90% of the RTL's lines or branches or on a cover bin neither hit nor listed
coverage:
	rm -rf $(BUILD)/coverage
	mkdir -p $(BUILD)/coverage
	$(COV_ENV) BUILD=$(BUILD) JOBS=$(JOBS) DVTOP_BIN=$(DVTOP_BIN) python3 dv/run_tests.py \
	  $(TEST_CHAINS) = dv/coverage.list --jobs $(JOBS) --logdir $(BUILD)/logs

# Every page of doc/ must build without a warning
docs:
	mkdir -p $(BUILD)/doc
	status=0; for page in doc/*.rst; do \
	  python3 -m docutils --halt=warning --report=warning $$page \
	    $(BUILD)/doc/$$(basename $$page .rst).html || status=1; \
	done; [ $$status = 0 ] && echo "docs: PASS"; exit $$status

formal:
	rm -rf $(BUILD)/formal
	mkdir -p $(BUILD)/formal
	BUILD=$(abspath $(BUILD)) python3 dv/run_tests.py formal/formal.list --jobs $(JOBS) \
	  --logdir $(BUILD)/formal-logs

accuracy:
	$(MAKE) -f dv/unit/fma/fma.mk accuracy
	$(MAKE) -f dv/unit/cvt/cvt.mk accuracy-cvt
	$(MAKE) -f dv/unit/fdiv/fdiv.mk accuracy-fdiv

traces:
	$(MAKE) -f dv/tests/traces.mk traces

clean:
	rm -rf $(BUILD)
