# ev_sb unit testbench under several seeds

BUILD ?= build
VERILATOR ?= verilator
include dv/coverage.mk
SB_DIR := $(BUILD)/sb
SB_SIM := $(SB_DIR)/obj/Vev_sb_tb
SB_SEEDS ?= 1 2 3

.PHONY: test-sb

$(SB_SIM): $(COV_MODE) dv/unit/sb/tb.f dv/unit/sb/ev_sb_tb.sv $(wildcard rtl/sb/*) rtl/ev_pkg.sv
	mkdir -p $(SB_DIR)
	$(VERILATOR) $(COV_VFLAGS) --binary --timing --assert -j 2 --build-jobs 2 -Wno-fatal -Werror-USERFATAL -Werror-USERERROR -Wno-lint -Wno-style \
	  --top-module ev_sb_tb -Mdir $(SB_DIR)/obj -f dv/unit/sb/tb.f \
	  > $(SB_DIR)/build.log 2>&1 || { tail -40 $(SB_DIR)/build.log; exit 1; }

test-sb: $(SB_SIM)
	@status=0; for seed in $(SB_SEEDS); do \
	  $(SB_SIM) $(COV_RUN) +seed=$$seed > $(SB_DIR)/run-$$seed.log 2>&1 \
	    && grep -q '^PASS' $(SB_DIR)/run-$$seed.log \
	    || { echo "ev_sb seed $$seed failed"; tail -5 $(SB_DIR)/run-$$seed.log; status=1; break; }; \
	done; [ $$status = 0 ] && echo "ev_sb: PASS"; exit $$status
