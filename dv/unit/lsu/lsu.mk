# ev_lsu unit testbench: real page checker, AXI memory, MMU, register file and scoreboard models

BUILD ?= build
VERILATOR ?= verilator
include dv/coverage.mk
LSU_DIR := $(BUILD)/lsu
LSU_SIM := $(LSU_DIR)/obj/Vtb_ev_lsu
LSU_SEEDS ?= 1 2 3 4 5 6 7 8

.PHONY: test-lsu lsu-sim lsu-perf test-lsu-planq

lsu-sim: $(LSU_SIM)

$(LSU_SIM): $(COV_MODE) dv/unit/lsu/tb.f dv/unit/lsu/*.sv rtl/lsu/*.sv rtl/lsu/*.f
	mkdir -p $(LSU_DIR)
	$(VERILATOR) $(COV_VFLAGS) --binary --timing --assert -j 2 --build-jobs 2 -Wno-fatal -Werror-USERFATAL -Werror-USERERROR -Wno-lint -Wno-style \
	  --top-module tb_ev_lsu -Mdir $(LSU_DIR)/obj -f dv/unit/lsu/tb.f > $(LSU_DIR)/build.log 2>&1 \
	  || { tail -40 $(LSU_DIR)/build.log; exit 1; }

# every seed runs once with reads sampled at AR (catches a read passing an older
# write) and once with writes landing at W (catches a write passing an older read)
test-lsu: $(LSU_SIM)
	@set -e; for s in $(LSU_SEEDS); do for m in 1 0; do \
	  $(LSU_SIM) $(COV_RUN) +seed=$$s +strict_raw=$$m > $(LSU_DIR)/seed$$s-raw$$m.log 2>&1 || true; \
	  grep -q "^PASS tb_ev_lsu" $(LSU_DIR)/seed$$s-raw$$m.log \
	    || { grep -m5 "ERROR\|FAIL\|Assertion" $(LSU_DIR)/seed$$s-raw$$m.log; \
	         echo "FAIL tb_ev_lsu seed $$s strict_raw $$m"; exit 1; }; \
	done; done; echo "PASS test-lsu"

# streaming vle64/vse64 at LMUL 8 and unit-stride segment loads, 40-cycle memory, no backpressure
lsu-perf: $(LSU_SIM)
	$(LSU_SIM) $(COV_RUN) +test=perf | grep "perf\|PASS\|FAIL"

# ev_lsu_planq cycle by cycle against ev_fifo, random rates, with resets
LSU_PLANQ_SIM := $(LSU_DIR)/planq/Vtb_ev_lsu_planq

$(LSU_PLANQ_SIM): $(COV_MODE) dv/unit/lsu/planq.f dv/unit/lsu/tb_ev_lsu_planq.sv rtl/lsu/ev_lsu_planq*.sv \
  rtl/common/ev_fifo*.sv rtl/common/ev_ram_1r1w.sv
	mkdir -p $(LSU_DIR)/planq
	$(VERILATOR) $(COV_VFLAGS) --binary --timing --assert -j 2 --build-jobs 2 -Wno-fatal -Werror-USERFATAL -Werror-USERERROR -Wno-lint -Wno-style \
	  --top-module tb_ev_lsu_planq -Mdir $(LSU_DIR)/planq -f dv/unit/lsu/planq.f \
	  > $(LSU_DIR)/planq/build.log 2>&1 || { tail -40 $(LSU_DIR)/planq/build.log; exit 1; }

test-lsu-planq: $(LSU_PLANQ_SIM)
	@set -e; for s in 1 2 3; do \
	  $(LSU_PLANQ_SIM) $(COV_RUN) +seed=$$s > $(LSU_DIR)/planq/seed$$s.log 2>&1 || true; \
	  grep -q "^PASS tb_ev_lsu_planq" $(LSU_DIR)/planq/seed$$s.log \
	    || { grep -m5 "ERROR\|FAIL\|Assertion" $(LSU_DIR)/planq/seed$$s.log; \
	         echo "FAIL tb_ev_lsu_planq seed $$s"; exit 1; }; \
	  grep "^planq:" $(LSU_DIR)/planq/seed$$s.log; \
	done; echo "PASS test-lsu-planq"
