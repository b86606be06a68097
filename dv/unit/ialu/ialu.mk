# ev_ialu unit testbench against the reference package

BUILD ?= build
VERILATOR ?= verilator
include dv/coverage.mk
IALU_DIR := $(BUILD)/ialu
IALU_SIM := $(IALU_DIR)/obj/Vtb_ev_ialu
IALU_SEEDS ?= 1 2
IALU_COUNT ?= 100000
IALU_TB := dv/unit/ialu/ev_ialu_ref_pkg.sv dv/unit/ialu/tb_ev_ialu.sv
IALU_RESET_SIM := $(IALU_DIR)/reset_obj/Vtb_ev_ialu_reset
IALU_RESET_SEEDS ?= 1 2 3 4
IALU_RESET_CYCLES ?= 1 2 3

.PHONY: test-ialu

$(IALU_SIM): $(COV_MODE) rtl/ev_pkg.sv $(IALU_TB) $(wildcard rtl/ialu/*)
	mkdir -p $(IALU_DIR)
	$(VERILATOR) $(COV_VFLAGS) --binary --timing --assert -j 2 --build-jobs 2 -Wno-fatal -Werror-USERFATAL -Werror-USERERROR -Wno-lint -Wno-style \
	  --x-assign unique --x-initial unique --top-module tb_ev_ialu -Mdir $(IALU_DIR)/obj \
	  rtl/ev_pkg.sv -f rtl/ialu/ev_ialu.f -f rtl/ialu/ev_ialu_chk.f $(IALU_TB) \
	  > $(IALU_DIR)/build.log 2>&1 || { tail -40 $(IALU_DIR)/build.log; exit 1; }

$(IALU_RESET_SIM): $(COV_MODE) rtl/ev_pkg.sv dv/unit/ialu/tb_ev_ialu_reset.sv $(wildcard rtl/ialu/*)
	mkdir -p $(IALU_DIR)
	$(VERILATOR) $(COV_VFLAGS) --binary --timing --assert -j 2 --build-jobs 2 -Wno-fatal -Werror-USERFATAL -Werror-USERERROR -Wno-lint -Wno-style \
	  --x-assign unique --x-initial unique --top-module tb_ev_ialu_reset -Mdir $(IALU_DIR)/reset_obj \
	  rtl/ev_pkg.sv -f rtl/ialu/ev_ialu.f -f rtl/ialu/ev_ialu_chk.f dv/unit/ialu/tb_ev_ialu_reset.sv \
	  > $(IALU_DIR)/reset_build.log 2>&1 || { tail -40 $(IALU_DIR)/reset_build.log; exit 1; }

# Directed cases, then IALU_COUNT random operations per seed, from random initial state.
# Then resets of IALU_RESET_CYCLES cycles from random state with junk inputs before them.
test-ialu: $(IALU_SIM) $(IALU_RESET_SIM)
	@status=0; for seed in $(IALU_SEEDS); do \
	  $(IALU_SIM) $(COV_RUN) +seed=$$seed +count=$(IALU_COUNT) +verilator+rand+reset+2 \
	    +verilator+seed+$$seed > $(IALU_DIR)/run-$$seed.log 2>&1; \
	  grep -E 'MISMATCH|ERROR|FAILED|ev_ialu:|Assertion' $(IALU_DIR)/run-$$seed.log | head -20; \
	  grep -q '^PASS' $(IALU_DIR)/run-$$seed.log || { status=1; break; }; \
	done; \
	for cycles in $(IALU_RESET_CYCLES); do for seed in $(IALU_RESET_SEEDS); do \
	  [ $$status = 0 ] || break; \
	  log=$(IALU_DIR)/reset-$$cycles-$$seed.log; \
	  $(IALU_RESET_SIM) $(COV_RUN) +seed=$$seed +reset_cycles=$$cycles +verilator+rand+reset+2 \
	    +verilator+seed+$$seed > $$log 2>&1; \
	  grep -q '^PASS' $$log || { echo "tb_ev_ialu_reset +reset_cycles=$$cycles +seed=$$seed:"; \
	    grep -E 'Assertion|FAIL' $$log | head -5; status=1; }; \
	done; done; [ $$status = 0 ] && echo "ev_ialu: PASS"; exit $$status
