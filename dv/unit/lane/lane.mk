# Lane unit testbench: four lanes with the operand exchange under several seeds.
# test-lane uses the testbench's behavioral FMA, test-lane-fma the real ev_fma.

BUILD ?= build
VERILATOR ?= verilator
include dv/coverage.mk
LANE_DIR := $(BUILD)/lane
LANE_SIM := $(LANE_DIR)/obj/tb_ev_lane
LANE_FMA_SIM := $(LANE_DIR)/obj_fma/tb_ev_lane
LANE_SEEDS := 1 2 3 4
# The build is most of the test. At -O0 the test took 287 s of CPU (91 s of it the four
# seeds), at -O1 329 s (13 s) and with -O1 for the fast code only 341 s (18 s).
MODEL_OPT ?= -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0
LANE_VFLAGS := --binary --timing --assert -j 2 --build-jobs 2 -Wno-fatal -Werror-USERFATAL -Werror-USERERROR -Wno-lint -Wno-style \
  --top-module tb_ev_lane $(MODEL_OPT)

.PHONY: test-lane test-lane-fma

LANE_UNITS := $(wildcard rtl/ialu/* rtl/cvt/* rtl/fdiv/*)

$(LANE_SIM): $(COV_MODE) dv/unit/lane/tb.f $(wildcard dv/unit/lane/*.sv) $(wildcard rtl/lane/*) $(LANE_UNITS) \
    rtl/ev_pkg.sv
	mkdir -p $(LANE_DIR)
	$(VERILATOR) $(LANE_VFLAGS) $(COV_VFLAGS) -Mdir $(LANE_DIR)/obj -o tb_ev_lane -f dv/unit/lane/tb.f \
	  > $(LANE_DIR)/build.log 2>&1 || { tail -40 $(LANE_DIR)/build.log; exit 1; }

# the real FMA replaces the behavioral one
$(LANE_FMA_SIM): $(COV_MODE) dv/unit/lane/tb.f $(wildcard dv/unit/lane/*.sv) $(wildcard rtl/lane/*) \
    $(wildcard rtl/fma/*) $(LANE_UNITS) rtl/ev_pkg.sv
	mkdir -p $(LANE_DIR)
	sed -e 's|^dv/unit/lane/ev_fma_beh.sv|-f rtl/fma/ev_fma.f|' -e '/^rtl\/fma\/ev_lzc.sv/d' \
	  dv/unit/lane/tb.f > $(LANE_DIR)/tb_fma.f
	$(VERILATOR) $(LANE_VFLAGS) $(COV_VFLAGS) -Mdir $(LANE_DIR)/obj_fma -o tb_ev_lane -f $(LANE_DIR)/tb_fma.f \
	  > $(LANE_DIR)/build_fma.log 2>&1 || { tail -40 $(LANE_DIR)/build_fma.log; exit 1; }

test-lane: $(LANE_SIM)
	@status=0; for seed in $(LANE_SEEDS); do \
	  $(LANE_SIM) $(COV_RUN) +seed=$$seed +batches=60 > $(LANE_DIR)/run-$$seed.log 2>&1 \
	    && grep -q '^PASS' $(LANE_DIR)/run-$$seed.log \
	    || { echo "ev_lane seed $$seed failed"; tail -5 $(LANE_DIR)/run-$$seed.log; status=1; break; }; \
	done; [ $$status = 0 ] && echo "ev_lane: all seeds PASS"; exit $$status

test-lane-fma: $(LANE_FMA_SIM)
	@$(LANE_FMA_SIM) $(COV_RUN) +seed=1 +batches=30 > $(LANE_DIR)/run-fma.log 2>&1 \
	  && grep -q '^PASS' $(LANE_DIR)/run-fma.log \
	  && echo "ev_lane with ev_fma: PASS" \
	  || { echo "ev_lane with ev_fma failed"; tail -5 $(LANE_DIR)/run-fma.log; exit 1; }
