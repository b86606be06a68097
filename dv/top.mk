# Top-level testbench of ev_top, included by the root Makefile

DVTOP_BUILD := $(BUILD)/dvtop
DVTOP_BIN := $(DVTOP_BUILD)/obj/ev_tb_top
DVTOP_LIST := dv/tests/top.list
DVTOP_LONG_LIST := dv/tests/top_long.list

# The shipped file lists are used once they and every list they name exist
DVTOP_FLISTS_OK := $(shell for f in rtl/ev_top.f rtl/ev_top_chk.f; do \
  [ -f $$f ] || { echo no; exit; }; \
  for g in $$(sed -n 's/^-f[[:space:]]*//p' $$f); do [ -f $$g ] || { echo no; exit; }; done; \
  done; echo yes)
ifeq ($(DVTOP_FLISTS_OK),yes)
DVTOP_RTL := -f rtl/ev_top.f -f rtl/ev_top_chk.f
else
# Bound checkers are compiled too (ev_lsu_chk is a unit, not a checker); DVTOP_EXCLUDE drops
# files that do not build yet
DVTOP_EXCLUDE ?=
DVTOP_RTL_ALL := $(filter-out rtl/ev_pkg.sv rtl/if/% $(DVTOP_EXCLUDE),$(shell find rtl -name '*.sv' | sort))
DVTOP_RTL := rtl/ev_pkg.sv $(filter %_pkg.sv,$(DVTOP_RTL_ALL)) $(sort $(wildcard rtl/if/*.sv)) \
  $(filter-out %_pkg.sv,$(DVTOP_RTL_ALL))
endif

DVTOP_TB := dv/tb/ev_tb_pkg.sv dv/model/ev_ref_mem_pkg.sv dv/model/ev_fp_ref_pkg.sv \
  dv/model/ev_ref_model_pkg.sv dv/tb/ev_axi_slave_bfm.sv dv/tb/ev_mmu_bfm.sv \
  dv/tb/ev_issue_bfm.sv dv/tb/ev_tb_cov.sv dv/tb/ev_tb_top.sv dv/tb/ev_tb_dpi.cpp

# Covergroups are always compiled; a run writes them only when given +COVERAGE_FILE
DVTOP_FLAGS := --binary --timing --assert --coverage-user -j 2 --build-jobs 2 --top-module ev_tb_top \
  -Wno-fatal -Wno-lint -Wno-style -Idv/tb \
  --x-assign unique --x-initial unique

.PHONY: test-top test-top-long dvtop-build dvtop-coverage

dvtop-build: $(DVTOP_BIN)

$(DVTOP_BIN): $(DVTOP_TB) $(wildcard dv/tb/*.svh) $(shell find rtl -name '*.sv' -o -name '*.f')
	mkdir -p $(DVTOP_BUILD)
	$(VERILATOR) $(DVTOP_FLAGS) -Mdir $(DVTOP_BUILD)/obj -o ev_tb_top \
	  $(DVTOP_RTL) $(DVTOP_TB) > $(DVTOP_BUILD)/build.log 2>&1 || \
	  { tail -40 $(DVTOP_BUILD)/build.log; exit 1; }

test-top: $(DVTOP_BIN)
	DVTOP_BIN=$(DVTOP_BIN) python3 dv/run_tests.py $(DVTOP_LIST) --known /dev/null \
	  --logdir $(DVTOP_BUILD)/logs

test-top-long: $(DVTOP_BIN)
	DVTOP_BIN=$(DVTOP_BIN) python3 dv/run_tests.py $(DVTOP_LONG_LIST) --known /dev/null \
	  --logdir $(DVTOP_BUILD)/logs-long

# The CI list with coverage written per run, then the summary; no figure is enforced
dvtop-coverage: $(DVTOP_BIN)
	rm -rf $(DVTOP_BUILD)/coverage
	mkdir -p $(DVTOP_BUILD)/coverage
	status=0; DVTOP_BIN=$(DVTOP_BIN) DVTOP_COVDIR=$(DVTOP_BUILD)/coverage \
	  python3 dv/run_tests.py $(DVTOP_LIST) --known /dev/null --logdir $(DVTOP_BUILD)/logs-cov \
	  || status=$$?; \
	python3 dv/tb/cov_report.py $(DVTOP_BUILD)/coverage/*.dat > $(DVTOP_BUILD)/coverage/summary.txt \
	  || exit 1; \
	cat $(DVTOP_BUILD)/coverage/summary.txt; exit $$status
