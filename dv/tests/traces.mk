# Vector traces of the RVV test programs, from Spike; the traces are committed

BUILD ?= build
PYTHON ?= python3
SPIKE_PACKAGE := spike==0.0.5.dev20
TRACE_DEBIAN := gcc-riscv64-unknown-elf device-tree-compiler
TRACE_START := dv/tests/cases/ev_start.S
TRACE_CASES := $(filter-out $(TRACE_START),$(wildcard dv/tests/cases/*.S))

.PHONY: traces trace-tools

# The cross compiler and dtc come from Debian, Spike from its Python package
trace-tools:
	@missing=; for package in $(TRACE_DEBIAN); do \
	  dpkg -s $$package > /dev/null 2>&1 || missing="$$missing $$package"; \
	done; \
	if [ -n "$$missing" ]; then \
	  sudo=; [ "$$(id -u)" -eq 0 ] || sudo=sudo; \
	  $$sudo apt-get update && $$sudo apt-get install -y --no-install-recommends $$missing; \
	fi
	$(PYTHON) -m pip install --quiet $(SPIKE_PACKAGE)
	@for tool in riscv64-unknown-elf-gcc riscv64-unknown-elf-objdump riscv64-unknown-elf-nm dtc; do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done

traces: trace-tools $(TRACE_CASES) $(TRACE_START) dv/tests/cases/ev_test.inc \
  dv/tests/cases/ev_test.ld dv/tests/gen_traces.py
	$(PYTHON) dv/tests/gen_traces.py --cases dv/tests/cases --out dv/tests/traces \
	  --build $(BUILD)/traces
	$(MAKE) -f dv/tests/traces.mk trace-heads

# CI replays the first 543 instructions of int_fixed (its SEW 8 and SEW 16 parts), and make
# test-top-long the whole trace
TRACE_HEADS := dv/tests/traces/int_fixed_head.trace

.PHONY: trace-heads

trace-heads: $(TRACE_HEADS)

dv/tests/traces/int_fixed_head.trace: dv/tests/traces/int_fixed.trace dv/tests/trace_head.py
	$(PYTHON) dv/tests/trace_head.py $< 543 $@

# The reference model alone against every committed trace
MODEL_TRACE_BIN := $(BUILD)/model_trace/obj/ev_model_trace
MODEL_TRACE_SRC := rtl/ev_pkg.sv dv/tb/ev_tb_pkg.sv dv/model/ev_ref_mem_pkg.sv \
  dv/model/ev_fp_ref_pkg.sv dv/model/ev_ref_model_pkg.sv dv/tb/ev_model_trace.sv

.PHONY: model-traces

$(MODEL_TRACE_BIN): $(MODEL_TRACE_SRC)
	mkdir -p $(BUILD)/model_trace
	verilator --binary -j 2 --build-jobs 2 -Wno-fatal -Werror-USERFATAL -Werror-USERERROR -Wno-lint -Wno-style \
	  --top-module ev_model_trace -Mdir $(BUILD)/model_trace/obj -o ev_model_trace \
	  $(MODEL_TRACE_SRC) > $(BUILD)/model_trace/build.log 2>&1 || \
	  { tail -40 $(BUILD)/model_trace/build.log; exit 1; }

model-traces: $(MODEL_TRACE_BIN)
	@test -n "$(wildcard dv/tests/traces/*.trace)" || { echo "model-traces: no traces"; exit 1; }
	@status=0; for t in $(wildcard dv/tests/traces/*.trace); do \
	  out=$$($(MODEL_TRACE_BIN) +TRACE=$$t) || { echo "FAIL $$t: model exited with $$?"; status=1; }; \
	  echo "$$out" | grep -E '^(PASS|FAIL|\[)'; \
	  echo "$$out" | grep -q '^PASS' || status=1; \
	done; exit $$status

# The reference model's legality answers against a second reading of the specification
MODEL_LEGALITY_BIN := $(BUILD)/model_legality/obj/ev_model_legality
MODEL_LEGALITY_SRC := rtl/ev_pkg.sv dv/tb/ev_tb_pkg.sv dv/model/ev_ref_mem_pkg.sv \
  dv/model/ev_fp_ref_pkg.sv dv/model/ev_ref_model_pkg.sv dv/tb/ev_model_legality.sv

.PHONY: model-legality

$(MODEL_LEGALITY_BIN): $(MODEL_LEGALITY_SRC)
	mkdir -p $(BUILD)/model_legality
	verilator --binary -j 2 --build-jobs 2 -Wno-fatal -Werror-USERFATAL -Werror-USERERROR -Wno-lint -Wno-style \
	  --top-module ev_model_legality -Mdir $(BUILD)/model_legality/obj -o ev_model_legality \
	  $(MODEL_LEGALITY_SRC) > $(BUILD)/model_legality/build.log 2>&1 || \
	  { tail -40 $(BUILD)/model_legality/build.log; exit 1; }

model-legality: $(MODEL_LEGALITY_BIN)
	@out=$$($(MODEL_LEGALITY_BIN)); echo "$$out" | grep -v '^- '; \
	  echo "$$out" | grep -q '^PASS model_legality' || exit 1
