# ev_cvt unit testbench and its accuracy run

BUILD ?= build
VERILATOR ?= verilator
include dv/coverage.mk
PYTHON ?= python3
CVT_DIR := $(BUILD)/cvt
CVT_SIM := $(CVT_DIR)/obj/Vtb_ev_cvt
CVT_SEED ?= 1
CVT_COUNT ?= 3000
ACCURACY_COUNT ?= 1000000
ACCURACY_SEED ?= 2026
ACCURACY_JOBS ?= 2
CVT_GEN := dv/unit/cvt/gen_vectors.py
CVT_OPS = $(shell $(PYTHON) -B $(CVT_GEN) --list)
CVT_DEPS := rtl/ev_pkg.sv rtl/fma/ev_lzc.sv $(wildcard rtl/cvt/*.sv) rtl/cvt/ev_cvt.f \
  rtl/cvt/ev_cvt_chk.f dv/unit/cvt/tb_ev_cvt.sv

.PHONY: test-cvt accuracy-cvt

$(CVT_SIM): $(COV_MODE) $(CVT_DEPS)
	mkdir -p $(CVT_DIR)/obj
	$(VERILATOR) $(COV_VFLAGS) --binary --timing --assert -j 2 --build-jobs 2 -Wno-fatal -Werror-USERFATAL -Werror-USERERROR -Wno-lint -Wno-style \
	  --top-module tb_ev_cvt -Mdir $(CVT_DIR)/obj -MAKEFLAGS "OPT_FAST=-O2" \
	  rtl/ev_pkg.sv rtl/fma/ev_lzc.sv -f rtl/cvt/ev_cvt.f -f rtl/cvt/ev_cvt_chk.f \
	  dv/unit/cvt/tb_ev_cvt.sv \
	  > $(CVT_DIR)/obj/build.log 2>&1 || { tail -40 $(CVT_DIR)/obj/build.log; exit 1; }

# CI subset: CVT_COUNT elements of every operation, with bubbles and resets in mid-traffic
test-cvt: $(CVT_SIM)
	$(PYTHON) -B $(CVT_GEN) --count $(CVT_COUNT) --seed $(CVT_SEED) --out $(CVT_DIR)/vectors.txt
	$(CVT_SIM) $(COV_RUN) +vectors=$(CVT_DIR)/vectors.txt +reset_every=20011 > $(CVT_DIR)/test-cvt.log 2>&1; \
	  status=$$?; grep -E 'MISMATCH|PROTOCOL|passed|failed|rror' $(CVT_DIR)/test-cvt.log | head -40; \
	  exit $$status

# ACCURACY_COUNT elements of every operation, one vector file per operation,
# removed after its run
accuracy-cvt: $(CVT_SIM)
	mkdir -p $(CVT_DIR)/accuracy
	rm -f $(CVT_DIR)/accuracy/*.log
	echo $(CVT_OPS) | tr ' ' '\n' | xargs -P $(ACCURACY_JOBS) -I{} sh -c '\
	  $(PYTHON) -B $(CVT_GEN) --only {} --count $(ACCURACY_COUNT) --seed $(ACCURACY_SEED) \
	    --out $(CVT_DIR)/accuracy/{}.txt && \
	  $(CVT_SIM) +vectors=$(CVT_DIR)/accuracy/{}.txt +bubbles=0 +all_active > $(CVT_DIR)/accuracy/{}.log 2>&1; \
	  rm -f $(CVT_DIR)/accuracy/{}.txt; true'
	@for op in $(CVT_OPS); do \
	  grep -H -E 'passed, .* failed' $(CVT_DIR)/accuracy/$$op.log \
	    || echo "$$op: no summary line (run did not finish)"; \
	done | tee $(CVT_DIR)/accuracy/summary.txt
	@! grep -q -E '[1-9][0-9]* words failed|[1-9][0-9]* protocol|no summary' $(CVT_DIR)/accuracy/summary.txt
