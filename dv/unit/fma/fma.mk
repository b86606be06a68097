# ev_fma unit testbench and the FP accuracy run

BUILD ?= build
VERILATOR ?= verilator
include dv/coverage.mk
PYTHON ?= python3
FMA_DIR := $(BUILD)/fma
FMA_SIM := $(FMA_DIR)/obj/Vtb_ev_fma
FMA_FAST_SIM := $(FMA_DIR)/obj_fast/Vtb_ev_fma
FMA_SEED ?= 1
FMA_COUNT ?= 3000
ACCURACY_COUNT ?= 1000000
ACCURACY_SEED ?= 2026
ACCURACY_JOBS ?= 3
ACCURACY_CHECK ?= rtl
FMA_RTL_F := rtl/fma/ev_fma.f
FMA_CHK_F := rtl/fma/ev_fma_chk.f
FMA_TB := dv/model/ev_fp_ref_pkg.sv dv/unit/fma/tb_ev_fma.sv
FMA_RTL := -f $(FMA_RTL_F) -f $(FMA_CHK_F)
FMA_COMBOS = $(shell $(PYTHON) -B -c "import sys; sys.path.insert(0, 'dv/unit/fma'); \
	import gen_vectors as g; print(' '.join(f + ':' + o for f, o in g.combos()))")

.PHONY: test-fma test-fp-ref accuracy fma-sim

fma-sim: $(FMA_SIM)

# $(1) object folder, $(2) extra Verilator options
define fma_build
	mkdir -p $(1)
	$(VERILATOR) --binary --timing --assert -j 2 --build-jobs 2 -Wno-fatal -Werror-USERFATAL -Werror-USERERROR -Wno-lint \
	  -Wno-style --top-module tb_ev_fma -Mdir $(1) $(2) \
	  rtl/ev_pkg.sv $(FMA_RTL) $(FMA_TB) > $(1)/build.log 2>&1 \
	  || { tail -40 $(1)/build.log; exit 1; }
endef

FMA_DEPS := rtl/ev_pkg.sv $(FMA_TB) $(wildcard rtl/fma/*.sv) $(FMA_RTL_F) $(FMA_CHK_F)

$(FMA_SIM): $(COV_MODE) $(FMA_DEPS)
	$(call fma_build,$(FMA_DIR)/obj,$(COV_VFLAGS))

# The accuracy run simulates about 26 million cycles, so its build is optimized for speed
$(FMA_FAST_SIM): $(FMA_DEPS)
	$(call fma_build,$(FMA_DIR)/obj_fast,-MAKEFLAGS "OPT_FAST=-O2")

# CI subset: the directed cases, then every format and op with FMA_COUNT random elements
# each, checked on the unit and on the reference model
test-fma: $(FMA_SIM)
	$(FMA_SIM) $(COV_RUN) +vectors=dv/tests/cases/fma_directed.vec +check=both \
	  > $(FMA_DIR)/test-fma-directed.log 2>&1; status=$$?; \
	  grep -v '^MISMATCH' $(FMA_DIR)/test-fma-directed.log | grep -E 'passed|failed|rror'; \
	  [ $$status = 0 ] || exit 1; \
	  $(PYTHON) dv/unit/fma/gen_vectors.py --count $(FMA_COUNT) --seed $(FMA_SEED) \
	    --out $(FMA_DIR)/vectors.txt || exit 1; \
	  $(FMA_SIM) $(COV_RUN) +vectors=$(FMA_DIR)/vectors.txt +check=both +reset_at=1000 > $(FMA_DIR)/test-fma.log 2>&1 \
	    || status=1; \
	  grep -v '^MISMATCH' $(FMA_DIR)/test-fma.log | grep -E 'passed|failed|rror'; \
	  exit $$status

# The reference model alone on the same vectors
test-fp-ref: $(FMA_SIM)
	$(FMA_SIM) $(COV_RUN) +vectors=dv/tests/cases/fma_directed.vec +check=ref
	$(PYTHON) dv/unit/fma/gen_vectors.py --count $(FMA_COUNT) --seed $(FMA_SEED) \
	  --out $(FMA_DIR)/vectors.txt
	$(FMA_SIM) $(COV_RUN) +vectors=$(FMA_DIR)/vectors.txt +check=ref

# ACCURACY_COUNT elements per format and op on the unit (ACCURACY_CHECK=both adds the
# reference model); one vector file per combination, removed after its run
accuracy: $(FMA_FAST_SIM)
	mkdir -p $(FMA_DIR)/accuracy
	rm -f $(FMA_DIR)/accuracy/*.log
	echo $(FMA_COMBOS) | tr ' ' '\n' | xargs -P $(ACCURACY_JOBS) -I{} sh -c '\
	  name=$$(echo {} | tr : _); \
	  $(PYTHON) dv/unit/fma/gen_vectors.py --only {} --count $(ACCURACY_COUNT) \
	    --seed $(ACCURACY_SEED) --out $(FMA_DIR)/accuracy/$$name.txt && \
	  $(FMA_FAST_SIM) +vectors=$(FMA_DIR)/accuracy/$$name.txt +check=$(ACCURACY_CHECK) \
	    > $(FMA_DIR)/accuracy/$$name.log 2>&1; \
	  rm -f $(FMA_DIR)/accuracy/$$name.txt; true'
	@for combo in $(FMA_COMBOS); do \
	  name=$$(echo $$combo | tr : _); \
	  grep -H -E 'passed, .* failed' $(FMA_DIR)/accuracy/$$name.log \
	    || echo "$$name: no summary line (run did not finish)"; \
	done | tee $(FMA_DIR)/accuracy/summary.txt
	@! grep -q -E '[1-9][0-9]* failed|no summary' $(FMA_DIR)/accuracy/summary.txt
