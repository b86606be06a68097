# ev_perm unit testbench under several seeds

BUILD ?= build
VERILATOR ?= verilator
include dv/coverage.mk
PERM_DIR := $(BUILD)/perm_unit
PERM_SIM := $(PERM_DIR)/obj/Vtb_ev_perm
PERM_SEEDS ?= 1 2 3

.PHONY: test-perm

$(PERM_SIM): $(COV_MODE) dv/unit/perm/tb.f dv/unit/perm/tb_ev_perm.sv $(wildcard rtl/perm/*) rtl/ev_pkg.sv
	mkdir -p $(PERM_DIR)
	$(VERILATOR) $(COV_VFLAGS) --binary --timing --assert -j 2 --build-jobs 2 -Wno-fatal -Werror-USERFATAL -Werror-USERERROR -Wno-lint -Wno-style \
	  --top-module tb_ev_perm -Mdir $(PERM_DIR)/obj -f dv/unit/perm/tb.f \
	  > $(PERM_DIR)/build.log 2>&1 || { tail -40 $(PERM_DIR)/build.log; exit 1; }

test-perm: $(PERM_SIM)
	@status=0; for seed in $(PERM_SEEDS); do \
	  $(PERM_SIM) $(COV_RUN) +seed=$$seed > $(PERM_DIR)/run-$$seed.log 2>&1 \
	    && grep -q '^PASS' $(PERM_DIR)/run-$$seed.log \
	    || { echo "ev_perm seed $$seed failed"; tail -5 $(PERM_DIR)/run-$$seed.log; status=1; break; }; \
	done; [ $$status = 0 ] && echo "ev_perm: PASS"; exit $$status
