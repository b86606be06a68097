# ev_seq unit testbench: directed cases under several seeds and backpressure levels

BUILD ?= build
VERILATOR ?= verilator
include dv/coverage.mk
SEQ_DIR := $(BUILD)/seq
SEQ_SIM := $(SEQ_DIR)/obj/Vev_seq_tb
SEQ_RUNS := 1:30:0 2:0:0 3:50:1 4:80:2 5:30:3

.PHONY: test-seq

$(SEQ_SIM): $(COV_MODE) dv/unit/seq/tb.f dv/unit/seq/ev_seq_tb.sv $(wildcard rtl/seq/*) rtl/ev_pkg.sv
	mkdir -p $(SEQ_DIR)
	$(VERILATOR) $(COV_VFLAGS) --binary --timing --assert -j 2 --build-jobs 2 -Wno-fatal -Wno-lint -Wno-style \
	  --top-module ev_seq_tb -Mdir $(SEQ_DIR)/obj -f dv/unit/seq/tb.f \
	  > $(SEQ_DIR)/build.log 2>&1 || { tail -40 $(SEQ_DIR)/build.log; exit 1; }

# each run is seed:backpressure percent:free delay
test-seq: $(SEQ_SIM)
	@status=0; for run in $(SEQ_RUNS); do \
	  set -- $$(echo $$run | tr : ' '); \
	  $(SEQ_SIM) $(COV_RUN) +seed=$$1 +backpressure=$$2 +free_delay=$$3 > $(SEQ_DIR)/run-$$1.log 2>&1 \
	    && grep -q '^PASSED' $(SEQ_DIR)/run-$$1.log \
	    || { echo "ev_seq run $$run failed"; tail -5 $(SEQ_DIR)/run-$$1.log; status=1; }; \
	done; [ $$status = 0 ] && echo "ev_seq: all runs passed"; exit $$status
