# ev_seq unit testbench: directed cases under several seeds and backpressure levels

BUILD ?= build
VERILATOR ?= verilator
include dv/coverage.mk
SEQ_DIR := $(BUILD)/seq
SEQ_SIM := $(SEQ_DIR)/obj/Vev_seq_tb
SEQ_RUNS := 1:30:0 2:0:0 3:50:1 4:80:2 5:30:3
SEQ_SWEEP_RUNS := 11:30:0 12:0:0 13:50:1 14:80:2
SEQ_SWEEP_INSNS := 4000
SEQ_TB := dv/unit/seq/ev_seq_tb.sv dv/unit/seq/ev_seq_sweep.svh dv/unit/seq/ev_seq_rules.svh \
  dv/unit/seq/ev_seq_groups.svh \
  dv/tb/ev_tb_pkg.sv \
  dv/model/ev_ref_mem_pkg.sv dv/model/ev_fp_ref_pkg.sv dv/model/ev_ref_model_pkg.sv

.PHONY: test-seq

# The model is compiled at -O0. Most of the build is one large C++ file, which -Os took most of
# 16 minutes to compile, and the runs are short at any optimization.
MODEL_OPT ?= -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0

$(SEQ_SIM): $(COV_MODE) dv/unit/seq/tb.f $(SEQ_TB) $(wildcard rtl/seq/*) rtl/ev_pkg.sv
	mkdir -p $(SEQ_DIR)
	$(VERILATOR) $(COV_VFLAGS) --binary --timing --assert -j 2 --build-jobs 2 -Wno-fatal -Werror-USERFATAL -Werror-USERERROR -Wno-lint -Wno-style \
	  --top-module ev_seq_tb -Idv/unit/seq $(MODEL_OPT) -Mdir $(SEQ_DIR)/obj -f dv/unit/seq/tb.f \
	  > $(SEQ_DIR)/build.log 2>&1 || { tail -40 $(SEQ_DIR)/build.log; exit 1; }

# each run is seed:backpressure percent:free delay; the sweep runs give every answer to random
# encodings against the reference model. The first failing run ends the test, because a run
# that fails often goes on to the cycle watchdog, which makes a mutant's kill cost every run.
test-seq: $(SEQ_SIM)
	@status=0; for run in $(SEQ_RUNS) $(addprefix sweep:,$(SEQ_SWEEP_RUNS)); do \
	  sweep=; case $$run in sweep:*) sweep=+sweep=$(SEQ_SWEEP_INSNS); run=$${run#sweep:};; esac; \
	  set -- $$(echo $$run | tr : ' '); \
	  log=$(SEQ_DIR)/run-$$1.log; \
	  $(SEQ_SIM) $(COV_RUN) $$sweep +seed=$$1 +backpressure=$$2 +free_delay=$$3 > $$log 2>&1 \
	    && grep -q '^PASSED' $$log \
	    || { echo "ev_seq run $$run $$sweep failed"; grep ERROR $$log | head -5; tail -3 $$log; \
	         status=1; break; }; \
	done; [ $$status = 0 ] && echo "ev_seq: all runs passed"; exit $$status
