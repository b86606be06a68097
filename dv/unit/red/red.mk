# ev_red unit testbench: SoftFloat and Python reference cases under several seeds

BUILD ?= build
VERILATOR ?= verilator
include dv/coverage.mk
PYTHON ?= python3
RED_DIR := $(BUILD)/red_unit
RED_SIM := $(RED_DIR)/obj/Vtb_ev_red
RED_SEEDS ?= 1 2 3
RED_COUNT ?= 6
# Comma-separated instructions whose cases run, all when empty. A mutant row sets it to the
# instructions that reach its line. It is read only by the runs, never by the build.
RED_INSTRS ?=

# At -O1 the four-lane model builds in under 2 GB, where one file at -Os needed 3 GB, and a seed
# runs in about half a minute. At -O0 one seed ran for over 14 minutes.
MODEL_OPT ?= -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O1 -MAKEFLAGS OPT_GLOBAL=-O1

# Hierarchical verilation of the lane arithmetic blocks (red_hier.vlt). Against the flat model
# it took about the same build CPU (932 s against 927 s, the flat build at a lower load) and
# 1.0 GB instead of 1.8 GB, and a seed took 43 to 48 s of CPU instead of 97 to 112 s. The
# coverage build stays flat, because it was not tried hierarchically.
ifeq ($(COVERAGE),1)
RED_HIER :=
else
RED_HIER := --hierarchical dv/unit/red/red_hier.vlt
endif

.PHONY: test-red

$(RED_SIM): $(COV_MODE) dv/unit/red/tb.f dv/unit/red/tb_ev_red.sv dv/unit/red/tb_red_lane.sv \
  $(wildcard rtl/red/*) $(wildcard rtl/fma/*) $(wildcard rtl/ialu/*) $(wildcard rtl/cvt/*) \
  rtl/lane/ev_lane_pkg.sv rtl/lane/ev_lane_red.sv rtl/if/ev_red_lane_if.sv rtl/ev_pkg.sv \
  dv/unit/red/red_hier.vlt
	mkdir -p $(RED_DIR)
	$(VERILATOR) --binary --timing --assert -j 2 --build-jobs 2 -Wno-fatal -Werror-USERFATAL -Werror-USERERROR -Wno-lint -Wno-style \
	  --top-module tb_ev_red $(MODEL_OPT) $(COV_VFLAGS) $(RED_HIER) -Mdir $(RED_DIR)/obj -f dv/unit/red/tb.f \
	  > $(RED_DIR)/build.log 2>&1 || { tail -40 $(RED_DIR)/build.log; exit 1; }

# Each seed draws its own cases; seed 2 also resets the unit in mid-instruction. The first
# failing seed ends the test, so a mutant that the first seed kills costs one run.
test-red: $(RED_SIM)
	@status=0; for seed in $(RED_SEEDS); do \
	  $(PYTHON) dv/unit/red/gen_vectors.py --seed $$seed --count $(RED_COUNT) \
	    $(if $(RED_INSTRS),--only $(RED_INSTRS)) \
	    --out $(RED_DIR)/cases-$$seed.txt || { status=1; continue; }; \
	  reset=$$( [ $$seed = 2 ] && echo +reset_case=40 ); \
	  $(RED_SIM) $(COV_RUN) +vectors=$(RED_DIR)/cases-$$seed.txt +seed=$$seed $$reset \
	    > $(RED_DIR)/run-$$seed.log 2>&1 \
	    && grep -q '^PASS' $(RED_DIR)/run-$$seed.log \
	    || { echo "ev_red seed $$seed failed"; grep -m 10 ERROR $(RED_DIR)/run-$$seed.log; \
	         tail -2 $(RED_DIR)/run-$$seed.log; status=1; break; }; \
	done; [ $$status = 0 ] && echo "ev_red: PASS"; exit $$status
