# Vector traces of the RVV test programs, from QEMU user mode; the traces are committed

BUILD ?= build
PYTHON ?= python3
TRACE_CASES := $(wildcard dv/tests/cases/*.S)

.PHONY: traces

# Needs the Debian packages gcc-riscv64-unknown-elf and qemu-user
traces: $(TRACE_CASES) dv/tests/cases/ev_test.inc dv/tests/gen_traces.py
	@for tool in riscv64-unknown-elf-gcc riscv64-unknown-elf-objdump riscv64-unknown-elf-nm \
	  qemu-riscv64; do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done
	$(PYTHON) dv/tests/gen_traces.py --cases dv/tests/cases --out dv/tests/traces \
	  --build $(BUILD)/traces
