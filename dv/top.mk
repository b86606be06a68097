# Top-level testbench of ev_top, included by the root Makefile

include dv/coverage.mk

DVTOP_BUILD := $(BUILD)/dvtop
DVTOP_BIN := $(DVTOP_BUILD)/obj/ev_tb_top
DVTOP_LIST := dv/tests/top.list
DVTOP_LONG_LIST := dv/tests/top_long.list

# The shipped file lists name every source; a missing list stops the build
DVTOP_FLISTS := rtl/ev_top.f rtl/ev_top_chk.f
DVTOP_FLISTS_MISSING := $(shell for f in $(DVTOP_FLISTS); do \
  [ -f $$f ] || { echo $$f; continue; }; \
  for g in $$(sed -n 's/^-f[[:space:]]*//p' $$f); do [ -f $$g ] || echo $$g; done; done)
DVTOP_RTL := $(addprefix -f ,$(DVTOP_FLISTS))

DVTOP_TB := dv/tb/ev_tb_pkg.sv dv/model/ev_ref_mem_pkg.sv dv/model/ev_fp_ref_pkg.sv \
  dv/model/ev_ref_model_pkg.sv dv/tb/ev_axi_slave_bfm.sv dv/tb/ev_mmu_bfm.sv \
  dv/tb/ev_issue_bfm.sv dv/tb/ev_tb_cov.sv dv/tb/ev_tb_top.sv dv/tb/ev_tb_dpi.cpp

# Covergroups are always compiled, and line coverage with COVERAGE=1; a run writes its counts
# only when given +COVERAGE_FILE.
# Verilator joins its output files into DVTOP_GROUPS compile units. The number is fixed, not
# the job count, so that the units balance over any number of jobs and ccache can reuse them.
DVTOP_JOBS ?= 2
DVTOP_GROUPS ?= 24

# The model is compiled at -O1, which took about a third of the CPU time of -Os to compile
# and gave faster tests. Its run-once code goes at -O0 and dv/top.vlt keeps the lane units out
# of the root class, because the build then took a quarter less CPU and the tests were no slower.
DVTOP_OPT ?= -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O1
DVTOP_VLT := dv/top.vlt
# A checker's $fatal or $error at elaboration is only a warning under -Wno-fatal, so
# -Werror-USERFATAL and -Werror-USERERROR turn them back into errors. The unit testbench
# builds pass the same flags.
DVTOP_FLAGS := --binary --timing --assert --coverage-user $(DVTOP_VLT) $(DVTOP_OPT) $(COV_VFLAGS) \
  -j $(DVTOP_JOBS) --build-jobs $(DVTOP_JOBS) \
  --output-groups $(DVTOP_GROUPS) --top-module ev_tb_top \
  -Wno-fatal -Werror-USERFATAL -Werror-USERERROR -Wno-lint -Wno-style -Idv/tb \
  --x-assign unique --x-initial unique

.PHONY: test-top test-top-long dvtop-build

dvtop-build: $(DVTOP_BIN)

$(DVTOP_BIN): $(DVTOP_TB) $(DVTOP_VLT) $(COV_MODE) $(wildcard dv/tb/*.svh) $(shell find rtl -name '*.sv' -o -name '*.f')
	$(if $(DVTOP_FLISTS_MISSING),$(error missing file list: $(DVTOP_FLISTS_MISSING)))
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
