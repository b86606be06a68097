# ev_sb unit testbench under several seeds, and once more with the lane's rows
# counted from its read reports (FMA_FIXED_WR)

BUILD ?= build
VERILATOR ?= verilator
include dv/coverage.mk
SB_DIR := $(BUILD)/sb
SB_SIM := $(SB_DIR)/obj/Vev_sb_tb
SB_SEEDS ?= 1 2 3
SB_FIXED_DIR := $(BUILD)/sb_fixed
SB_FIXED_SIM := $(SB_FIXED_DIR)/obj/Vev_sb_tb
SB_FIXED_SEEDS ?= 1

SB_DEPS := $(COV_MODE) dv/unit/sb/tb.f dv/unit/sb/ev_sb_tb.sv $(wildcard rtl/sb/*) rtl/ev_pkg.sv
SB_VFLAGS := $(COV_VFLAGS) --binary --timing --assert -j 2 --build-jobs 2 -Wno-fatal -Werror-USERFATAL -Werror-USERERROR -Wno-lint -Wno-style \
  --top-module ev_sb_tb -f dv/unit/sb/tb.f

.PHONY: test-sb test-sb-fixed

$(SB_SIM): $(SB_DEPS)
	mkdir -p $(SB_DIR)
	$(VERILATOR) $(SB_VFLAGS) -Mdir $(SB_DIR)/obj \
	  > $(SB_DIR)/build.log 2>&1 || { tail -40 $(SB_DIR)/build.log; exit 1; }

$(SB_FIXED_SIM): $(SB_DEPS)
	mkdir -p $(SB_FIXED_DIR)
	$(VERILATOR) $(SB_VFLAGS) -GFMA_FIXED_WR=1 -Mdir $(SB_FIXED_DIR)/obj \
	  > $(SB_FIXED_DIR)/build.log 2>&1 || { tail -40 $(SB_FIXED_DIR)/build.log; exit 1; }

test-sb: $(SB_SIM)
	@status=0; for seed in $(SB_SEEDS); do \
	  $(SB_SIM) $(COV_RUN) +seed=$$seed > $(SB_DIR)/run-$$seed.log 2>&1 \
	    && grep -q '^PASS' $(SB_DIR)/run-$$seed.log \
	    || { echo "ev_sb seed $$seed failed"; tail -5 $(SB_DIR)/run-$$seed.log; status=1; break; }; \
	done; [ $$status = 0 ] && echo "ev_sb: PASS"; exit $$status

test-sb-fixed: $(SB_FIXED_SIM)
	@status=0; for seed in $(SB_FIXED_SEEDS); do \
	  $(SB_FIXED_SIM) $(COV_RUN) +seed=$$seed > $(SB_FIXED_DIR)/run-$$seed.log 2>&1 \
	    && grep -q '^PASS' $(SB_FIXED_DIR)/run-$$seed.log \
	    || { echo "ev_sb with FMA_FIXED_WR seed $$seed failed"; tail -5 $(SB_FIXED_DIR)/run-$$seed.log; status=1; break; }; \
	done; [ $$status = 0 ] && echo "ev_sb with FMA_FIXED_WR: PASS"; exit $$status
