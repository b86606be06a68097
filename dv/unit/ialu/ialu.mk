# ev_ialu unit testbench against the reference package

BUILD ?= build
VERILATOR ?= verilator
include dv/coverage.mk
IALU_DIR := $(BUILD)/ialu
IALU_SIM := $(IALU_DIR)/obj/Vtb_ev_ialu
IALU_SEEDS ?= 1 2
IALU_COUNT ?= 100000
IALU_TB := dv/unit/ialu/ev_ialu_ref_pkg.sv dv/unit/ialu/tb_ev_ialu.sv

.PHONY: test-ialu

$(IALU_SIM): $(COV_MODE) rtl/ev_pkg.sv $(IALU_TB) $(wildcard rtl/ialu/*)
	mkdir -p $(IALU_DIR)
	$(VERILATOR) $(COV_VFLAGS) --binary --timing --assert -j 2 --build-jobs 2 -Wno-fatal -Werror-USERFATAL -Werror-USERERROR -Wno-lint -Wno-style \
	  --x-assign unique --x-initial unique --top-module tb_ev_ialu -Mdir $(IALU_DIR)/obj \
	  rtl/ev_pkg.sv -f rtl/ialu/ev_ialu.f -f rtl/ialu/ev_ialu_chk.f $(IALU_TB) \
	  > $(IALU_DIR)/build.log 2>&1 || { tail -40 $(IALU_DIR)/build.log; exit 1; }

# Directed cases, then IALU_COUNT random operations per seed, from random initial state
test-ialu: $(IALU_SIM)
	@status=0; for seed in $(IALU_SEEDS); do \
	  $(IALU_SIM) $(COV_RUN) +seed=$$seed +count=$(IALU_COUNT) +verilator+rand+reset+2 \
	    +verilator+seed+$$seed > $(IALU_DIR)/run-$$seed.log 2>&1; \
	  grep -E 'MISMATCH|ERROR|FAILED|ev_ialu:|Assertion' $(IALU_DIR)/run-$$seed.log | head -20; \
	  grep -q '^PASS' $(IALU_DIR)/run-$$seed.log || { status=1; break; }; \
	done; [ $$status = 0 ] && echo "ev_ialu: PASS"; exit $$status
