# ev_lsu_chk unit testbench: directed and random checks under several seeds and MMU latencies

BUILD ?= build
VERILATOR ?= verilator
include dv/coverage.mk
LSU_CHK_DIR := $(BUILD)/lsuchk
LSU_CHK_SIM := $(LSU_CHK_DIR)/obj/Vtb_ev_lsu_chk
LSU_CHK_RUNS := 1:6:3000 2:1:3000 3:40:2000 4:12:5000

.PHONY: test-lsu-chk

$(LSU_CHK_SIM): $(COV_MODE) dv/unit/lsu_chk/tb.f dv/unit/lsu_chk/tb_ev_lsu_chk.sv $(wildcard rtl/lsu/ev_lsu_chk*) \
    rtl/lsu/ev_utlb.sv rtl/common/ev_ram_1r1w.sv rtl/common/ev_fifo.sv rtl/ev_pkg.sv
	mkdir -p $(LSU_CHK_DIR)
	$(VERILATOR) $(COV_VFLAGS) --binary --timing --assert -j 2 --build-jobs 2 -Wno-fatal -Werror-USERFATAL -Werror-USERERROR -Wno-lint -Wno-style \
	  --top-module tb_ev_lsu_chk -Mdir $(LSU_CHK_DIR)/obj -f dv/unit/lsu_chk/tb.f \
	  > $(LSU_CHK_DIR)/build.log 2>&1 || { tail -40 $(LSU_CHK_DIR)/build.log; exit 1; }

# each run is seed:maximum MMU latency:random checks, from random initial state
test-lsu-chk: $(LSU_CHK_SIM)
	@status=0; for run in $(LSU_CHK_RUNS); do \
	  set -- $$(echo $$run | tr : ' '); \
	  $(LSU_CHK_SIM) $(COV_RUN) +verilator+seed+$$1 +verilator+rand+reset+2 +mmu_latency=$$2 +n=$$3 > $(LSU_CHK_DIR)/run-$$1.log 2>&1 \
	    && grep -q '^PASS' $(LSU_CHK_DIR)/run-$$1.log \
	    || { echo "ev_lsu_chk run $$run failed"; tail -5 $(LSU_CHK_DIR)/run-$$1.log; status=1; break; }; \
	done; [ $$status = 0 ] && echo "ev_lsu_chk: all runs PASS"; exit $$status
