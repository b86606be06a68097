# ev_fdiv unit testbench and its accuracy run

BUILD ?= build
VERILATOR ?= verilator
include dv/coverage.mk
PYTHON ?= python3
FDIV_DIR := $(BUILD)/fdiv
FDIV_SIM := $(FDIV_DIR)/obj/Vtb_ev_fdiv
FDIV_FAST_SIM := $(FDIV_DIR)/obj_fast/Vtb_ev_fdiv
FDIV_SEED ?= 1
FDIV_COUNT ?= 4000
FDIV_ACCURACY_COUNT ?= 1000000
FDIV_ACCURACY_SEED ?= 2026
FDIV_ACCURACY_JOBS ?= 2
FDIV_EST_COUNT ?= 200000
FDIV_GEN := dv/unit/fdiv/gen_vectors.py
FDIV_EST_GEN := rtl/fdiv/gen_est_tables.py
FDIV_EST_PKG := rtl/fdiv/ev_fdiv_est_pkg.sv
FDIV_EST_SPIKE := dv/unit/fdiv/est_spike.vec
FDIV_RTL := rtl/ev_pkg.sv rtl/fma/ev_lzc.sv -f rtl/fdiv/ev_fdiv.f -f rtl/fdiv/ev_fdiv_chk.f
FDIV_DEPS := rtl/ev_pkg.sv rtl/fma/ev_lzc.sv $(wildcard rtl/fdiv/*.sv rtl/fdiv/*.f) \
  dv/unit/fdiv/tb_ev_fdiv.sv
FDIV_ACCURACY_COMBOS := div:16 div:32 div:64 rdiv:16 rdiv:32 rdiv:64 sqrt:16 sqrt:32 sqrt:64

.PHONY: test-fdiv accuracy-fdiv fdiv-sim check-est-tables

fdiv-sim: $(FDIV_SIM)

# $(1) object folder, $(2) extra Verilator options
define fdiv_build
	mkdir -p $(1)
	$(VERILATOR) --binary --timing --assert -j 2 --build-jobs 2 -Wno-fatal -Werror-USERFATAL -Werror-USERERROR -Wno-lint \
	  -Wno-style --top-module tb_ev_fdiv -Mdir $(1) $(2) \
	  $(FDIV_RTL) dv/unit/fdiv/tb_ev_fdiv.sv > $(1)/build.log 2>&1 \
	  || { tail -40 $(1)/build.log; exit 1; }
endef

$(FDIV_SIM): $(COV_MODE) $(FDIV_DEPS)
	$(call fdiv_build,$(FDIV_DIR)/obj,$(COV_VFLAGS))

$(FDIV_FAST_SIM): $(FDIV_DEPS)
	$(call fdiv_build,$(FDIV_DIR)/obj_fast,-MAKEFLAGS "OPT_FAST=-O2")

# $(1) vector file, $(2) log, $(3) extra plusargs
define fdiv_run
	$(FDIV_SIM) $(COV_RUN) +vectors=$(1) $(3) > $(2) 2>&1; status=$$?; \
	  grep -E 'passed|rror' $(2) | tail -3; \
	  grep -q -E ' passed, 0 failed' $(2) && [ $$status -eq 0 ]
endef

# CI subset: every op and width with FDIV_COUNT elements and a reset in
# mid-traffic, then Spike's estimates (every FP16 input and the FP32 and FP64
# special cases) and every pair of 8-bit operands of the integer divides.
# Every line of the Spike file must pass, and the estimate model must agree
# with it too, because the random FP32 and FP64 estimates come from the model.
test-fdiv: $(FDIV_SIM)
	$(PYTHON) $(FDIV_GEN) --count $(FDIV_COUNT) --seed $(FDIV_SEED) --out $(FDIV_DIR)/vectors.txt
	$(call fdiv_run,$(FDIV_DIR)/vectors.txt,$(FDIV_DIR)/test-fdiv.log,+reset_at=2000)
	$(PYTHON) $(FDIV_GEN) --check-estimates $(FDIV_EST_SPIKE)
	$(call fdiv_run,$(FDIV_EST_SPIKE),$(FDIV_DIR)/test-fdiv-est.log,+ready=100 +gap=0)
	@lines=$$(grep -c -v '^#' $(FDIV_EST_SPIKE)); \
	  grep -q -E "^$$lines passed, 0 failed" $(FDIV_DIR)/test-fdiv-est.log \
	  || { echo "test-fdiv: not every one of the $$lines lines of $(FDIV_EST_SPIKE) passed"; exit 1; }
	$(PYTHON) $(FDIV_GEN) --exhaustive-int --seed $(FDIV_SEED) --out $(FDIV_DIR)/int8.txt
	$(call fdiv_run,$(FDIV_DIR)/int8.txt,$(FDIV_DIR)/test-fdiv-int8.log,+ready=100 +gap=0)

# FDIV_ACCURACY_COUNT elements per format of vfdiv, vfrdiv and vfsqrt, and
# FDIV_EST_COUNT FP32 and FP64 estimates; one vector file per combination
accuracy-fdiv: $(FDIV_FAST_SIM)
	mkdir -p $(FDIV_DIR)/accuracy
	rm -f $(FDIV_DIR)/accuracy/*.log
	echo $(FDIV_ACCURACY_COMBOS) rec7:32 rec7:64 rsqrt7:32 rsqrt7:64 | tr ' ' '\n' \
	  | xargs -P $(FDIV_ACCURACY_JOBS) -I{} sh -c '\
	  name=$$(echo {} | tr : _); \
	  case {} in rec7*|rsqrt7*) count=$(FDIV_EST_COUNT);; *) count=$(FDIV_ACCURACY_COUNT);; esac; \
	  $(PYTHON) $(FDIV_GEN) --only {} --count $$count --seed $(FDIV_ACCURACY_SEED) --all-active \
	    --out $(FDIV_DIR)/accuracy/$$name.txt && \
	  $(FDIV_FAST_SIM) +vectors=$(FDIV_DIR)/accuracy/$$name.txt +ready=100 +gap=0 \
	    > $(FDIV_DIR)/accuracy/$$name.log 2>&1; \
	  rm -f $(FDIV_DIR)/accuracy/$$name.txt; true'
	@for combo in $(FDIV_ACCURACY_COMBOS) rec7:32 rec7:64 rsqrt7:32 rsqrt7:64; do \
	  name=$$(echo $$combo | tr : _); \
	  grep -H -E 'passed, .* failed' $(FDIV_DIR)/accuracy/$$name.log \
	    || echo "$$name: no summary line (run did not finish)"; \
	done | tee $(FDIV_DIR)/accuracy/summary.txt
	@! grep -q -E '[1-9][0-9]* failed|no summary' $(FDIV_DIR)/accuracy/summary.txt

# Runs the table generator on Spike again and compares its package and
# vector file with the committed ones. Spike and the cross compiler are
# installed as for make traces.
check-est-tables:
	$(MAKE) -f dv/tests/traces.mk trace-tools PYTHON="$(PYTHON)"
	mkdir -p $(FDIV_DIR)/est
	$(PYTHON) $(FDIV_EST_GEN) --out $(FDIV_DIR)/est/ev_fdiv_est_pkg.sv \
	  --vectors $(FDIV_DIR)/est/est_spike.vec
	diff $(FDIV_EST_PKG) $(FDIV_DIR)/est/ev_fdiv_est_pkg.sv
	diff -q $(FDIV_EST_SPIKE) $(FDIV_DIR)/est/est_spike.vec
	@echo "check-est-tables: $(FDIV_EST_PKG) and $(FDIV_EST_SPIKE) match Spike"
