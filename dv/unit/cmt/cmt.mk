# ev_cmt unit testbench under several seeds

BUILD ?= build
VERILATOR ?= verilator
include dv/coverage.mk
CMT_DIR := $(BUILD)/cmt
CMT_SIM := $(CMT_DIR)/obj/Vev_cmt_tb
CMT_SEEDS ?= 1 2 3 4 5

.PHONY: test-cmt

$(CMT_SIM): $(COV_MODE) dv/unit/cmt/tb.f dv/unit/cmt/ev_cmt_tb.sv $(wildcard rtl/cmt/*) rtl/ev_pkg.sv
	mkdir -p $(CMT_DIR)
	$(VERILATOR) $(COV_VFLAGS) --binary --timing --assert -j 2 --build-jobs 2 -Wno-fatal -Werror-USERFATAL -Werror-USERERROR -Wno-lint -Wno-style \
	  --top-module ev_cmt_tb -Mdir $(CMT_DIR)/obj -f dv/unit/cmt/tb.f \
	  > $(CMT_DIR)/build.log 2>&1 || { tail -40 $(CMT_DIR)/build.log; exit 1; }

test-cmt: $(CMT_SIM)
	@status=0; for seed in $(CMT_SEEDS); do \
	  $(CMT_SIM) $(COV_RUN) +seed=$$seed > $(CMT_DIR)/run-$$seed.log 2>&1 \
	    && grep -q '^PASS' $(CMT_DIR)/run-$$seed.log \
	    || { echo "ev_cmt seed $$seed failed"; tail -5 $(CMT_DIR)/run-$$seed.log; status=1; break; }; \
	done; [ $$status = 0 ] && echo "ev_cmt: PASS"; exit $$status
