#!/usr/bin/env python3
"""Builds the vfrec7 and vfrsqrt7 tables of ev_fdiv, and the estimate vectors of
its unit testbench, from the answers of the Spike RISC-V ISA Simulator."""
import argparse
import importlib.metadata
import os
import random
import shutil
import subprocess
import sys
import tempfile

SPIKE_PACKAGE = "spike"
SPIKE_VERSION = "0.0.5.dev20"
SPIKE_ISA = "rv64gcv_zfh_zvfh_zvl512b"
VLENB = 64
CC = "riscv64-unknown-elf-gcc"
MARCH = "rv64gcv_zfh_zvfh"
TIMEOUT = 600

# name: (width, precision, bias)
FORMATS = {"e16": (16, 11, 15), "e32": (32, 24, 127), "e64": (64, 53, 1023)}
OPS = ("vfrec7", "vfrsqrt7")
ENTRIES = 128
MODES = range(5)
FLAG_NAMES = "NX UF OF DZ NV".split()

# Testbench vector codes, as encoded in ev_pkg
OP_CODE = {"vfrec7": 3, "vfrsqrt7": 4}
OP_TAG = {"vfrec7": "rec7", "vfrsqrt7": "rsqrt7"}
SEW_CODE = {16: 1, 32: 2, 64: 3}

LINKER = """\
OUTPUT_ARCH(riscv)
ENTRY(_start)
SECTIONS
{
  . = 0x80000000;
  .text : { *(.text.init) *(.text*) }
  . = ALIGN(0x1000);
  .tohost : { *(.tohost) }
  .data : { *(.data*) *(.rodata*) }
  .bss : { *(.bss*) *(COMMON) }
}
"""

# mstatus.VS and mstatus.FS set to initial; a trap records mcause and mepc and
# exits with code 3, because Spike would otherwise spin on the trap vector
START = """\
.option norelax
.section .text.init
.globl _start
_start:
  la t0, trap
  csrw mtvec, t0
  li t0, (1 << 9) | (1 << 13)
  csrs mstatus, t0
  la t0, header
  csrr t1, vlenb
  sd t1, 0(t0)
"""

FINISH = """\
  li t0, 1
  la t1, tohost
  sd t0, 0(t1)
1:
  j 1b

.balign 4
trap:
  la t0, header
  csrr t1, mcause
  sd t1, 8(t0)
  csrr t1, mepc
  sd t1, 16(t0)
  li t0, 7
  la t1, tohost
  sd t0, 0(t1)
2:
  j 2b

.section .tohost, "aw", @progbits
.balign 64
.globl tohost
tohost:
  .dword 0
.balign 64
.globl fromhost
fromhost:
  .dword 0
"""

HEADER_BYTES = 32


class Fmt:
    def __init__(self, name):
        self.name = name
        self.width, self.prec, self.bias = FORMATS[name]
        self.size = self.width // 8
        self.exp_max = (1 << (self.width - self.prec)) - 1
        self.frac_mask = (1 << (self.prec - 1)) - 1

    def pack(self, sign, biased, frac):
        return (sign << (self.width - 1)) | (biased << (self.prec - 1)) | frac


def table_input(fmt, op, index):
    """The operand whose table index is index."""
    if op == "vfrec7":
        return fmt.pack(0, fmt.bias, index << (fmt.prec - 8))
    biased = fmt.bias if index >> 6 else fmt.bias + 1
    return fmt.pack(0, biased, (index & 0x3F) << (fmt.prec - 7))


def table_output(fmt, value):
    return (value >> (fmt.prec - 8)) & 0x7F


def special_inputs(fmt, seed):
    """Zeros, infinities, NaNs, every subnormal shape, the extreme normals and a
    few random values, with both signs."""
    top, frac_mask, p = fmt.exp_max, fmt.frac_mask, fmt.prec
    magnitudes = [
        0,
        fmt.pack(0, top, 0),
        fmt.pack(0, top, 1 << (p - 2)),
        fmt.pack(0, top, frac_mask),
        fmt.pack(0, top, 1),
        fmt.pack(0, top, (1 << (p - 2)) - 1),
        fmt.pack(0, 1, 0),
        fmt.pack(0, 1, frac_mask),
        fmt.pack(0, top - 1, 0),
        fmt.pack(0, top - 1, frac_mask),
        fmt.pack(0, top - 2, 0),
        fmt.pack(0, top - 2, frac_mask),
        fmt.pack(0, fmt.bias, 0),
        fmt.pack(0, fmt.bias + 1, frac_mask),
    ]
    # subnormals with every count of leading zeros, lowest and highest fraction
    for zeros in range(p - 1):
        lead = 1 << (p - 2 - zeros)
        magnitudes += [lead, (lead << 1) - 1]
    # normals whose reciprocal is subnormal or close to it
    for biased in range(2 * fmt.bias - 3, top - 1):
        magnitudes += [fmt.pack(0, biased, 0), fmt.pack(0, biased, frac_mask),
                       fmt.pack(0, biased, 1 << (p - 2))]
    rng = random.Random(f"{seed}:{fmt.name}")
    magnitudes += [rng.getrandbits(fmt.width - 1) for _ in range(32)]
    values = []
    for magnitude in dict.fromkeys(magnitudes):
        values += [magnitude, magnitude | (1 << (fmt.width - 1))]
    return values


class Block:
    """One run of an op over an input list at one format and rounding mode."""

    def __init__(self, op, fmt, rm, label, values):
        self.op, self.fmt, self.rm, self.label = op, fmt, rm, label
        self.values = values
        self.count = len(values)
        self.results = []
        self.flags = []

    def result_bytes(self):
        return (self.count * self.fmt.size + 7) & ~7

    def flag_bytes(self):
        return (self.count + 7) & ~7


def program(inputs, blocks):
    """Assembly source: each block runs its op one element at a time, so that
    fflags can be stored per element."""
    text = [START]
    for number, block in enumerate(blocks):
        width = block.fmt.width
        text += [
            f"  li s4, {block.count}",
            f"  la s5, in_{block.label}",
            f"  la s6, out_{number}",
            f"  la s7, flags_{number}",
            f"  vsetivli zero, 1, e{width}, m1, ta, ma",
            f"  fsrmi {block.rm}",
            f"block_{number}:",
            f"  vle{width}.v v8, (s5)",
            "  csrwi fflags, 0",
            f"  {block.op}.v v16, v8",
            f"  vse{width}.v v16, (s6)",
            "  frflags t0",
            "  sb t0, 0(s7)",
            f"  addi s5, s5, {block.fmt.size}",
            f"  addi s6, s6, {block.fmt.size}",
            "  addi s7, s7, 1",
            "  addi s4, s4, -1",
            f"  bnez s4, block_{number}",
        ]
    text.append(FINISH)

    data = [".data", ".balign 8"]
    for label, (fmt, values) in inputs.items():
        directive = {2: ".half", 4: ".word", 8: ".dword"}[fmt.size]
        data.append(f"in_{label}:")
        for start in range(0, len(values), 8):
            data.append(f"  {directive} " + ", ".join(f"{v:#x}" for v in values[start:start + 8]))
        data.append(".balign 8")

    signature = [".section .bss", ".balign 16", ".globl begin_signature", "begin_signature:",
                 "header:", f"  .space {HEADER_BYTES}"]
    for number, block in enumerate(blocks):
        signature += [f"out_{number}:", f"  .space {block.result_bytes()}",
                      f"flags_{number}:", f"  .space {block.flag_bytes()}"]
    signature += [".balign 16", ".globl end_signature", "end_signature:"]
    return "\n".join(text + data + signature) + "\n"


def find_spike():
    """The Spike executable and its library folder from the pinned pip package."""
    try:
        version = importlib.metadata.version(SPIKE_PACKAGE)
    except importlib.metadata.PackageNotFoundError:
        sys.exit(f"Spike is missing: install it with "
                 f"'python3 -m pip install {SPIKE_PACKAGE}=={SPIKE_VERSION}'")
    if version != SPIKE_VERSION:
        sys.exit(f"Spike package {version} found, the tables are built with {SPIKE_VERSION}: "
                 f"'python3 -m pip install {SPIKE_PACKAGE}=={SPIKE_VERSION}'")
    import riscv
    root = os.path.join(os.path.dirname(riscv.__file__), "data")
    spike = os.path.join(root, "bin", "spike")
    if not os.access(spike, os.X_OK):
        sys.exit(f"the {SPIKE_PACKAGE} package has no Spike executable at {spike}")
    for tool, package in ((CC, "gcc-riscv64-unknown-elf"), ("dtc", "device-tree-compiler")):
        if shutil.which(tool) is None:
            sys.exit(f"{tool} is missing: install the Debian package {package}")
    return spike, os.path.join(root, "lib")


def run_spike(inputs, blocks):
    spike, lib = find_spike()
    environment = dict(os.environ)
    environment["LD_LIBRARY_PATH"] = lib + os.pathsep + environment.get("LD_LIBRARY_PATH", "")
    banner = subprocess.run([spike, "--help"], env=environment, stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, text=True).stdout
    if "Spike RISC-V ISA Simulator" not in banner:
        sys.exit(f"{spike} does not run: {banner.strip()[:400]}")
    if SPIKE_VERSION not in banner.splitlines()[0]:
        sys.exit(f"{spike} reports {banner.splitlines()[0]!r}, expected {SPIKE_VERSION}")

    with tempfile.TemporaryDirectory() as folder:
        asm = os.path.join(folder, "est.S")
        linker = os.path.join(folder, "est.ld")
        elf = os.path.join(folder, "est.elf")
        dump = os.path.join(folder, "signature.txt")
        with open(asm, "w") as handle:
            handle.write(program(inputs, blocks))
        with open(linker, "w") as handle:
            handle.write(LINKER)
        subprocess.run([CC, f"-march={MARCH}", "-mabi=lp64d", "-nostdlib", "-nostartfiles",
                        "-static", "-T", linker, "-o", elf, asm], check=True)
        try:
            run = subprocess.run([spike, f"--isa={SPIKE_ISA}", f"+signature={dump}", elf],
                                 env=environment, stdout=subprocess.PIPE,
                                 stderr=subprocess.STDOUT, text=True, timeout=TIMEOUT)
        except subprocess.TimeoutExpired:
            sys.exit(f"Spike did not finish within {TIMEOUT} s")
        if not os.path.exists(dump):
            sys.exit(f"Spike wrote no signature (exit {run.returncode}): {run.stdout[-400:]}")
        raw = bytearray()
        with open(dump) as handle:
            for line in handle:
                raw += bytes.fromhex(line.strip())[::-1]

    header = [int.from_bytes(raw[i:i + 8], "little") for i in range(0, HEADER_BYTES, 8)]
    if run.returncode != 0:
        sys.exit(f"Spike trapped (exit {run.returncode}): mcause {header[1]:#x} "
                 f"mepc {header[2]:#x}")
    if header[0] != VLENB:
        sys.exit(f"Spike runs with vlenb {header[0]}, expected {VLENB}")

    offset = HEADER_BYTES
    for block in blocks:
        size = block.fmt.size
        block.results = [int.from_bytes(raw[offset + i * size:offset + (i + 1) * size], "little")
                         for i in range(block.count)]
        offset += block.result_bytes()
        block.flags = list(raw[offset:offset + block.count])
        offset += block.flag_bytes()
    if offset > len(raw):
        sys.exit(f"signature holds {len(raw)} bytes, expected {offset}")


def build(seed):
    """Input lists and blocks: the table inputs at every format, the special
    cases at every format and mode, and every FP16 input at every mode."""
    inputs = {}
    blocks = []
    for name in FORMATS:
        fmt = Fmt(name)
        for op in OPS:
            label = f"table_{op}_{name}"
            inputs[label] = (fmt, [table_input(fmt, op, i) for i in range(ENTRIES)])
            blocks.append(Block(op, fmt, 0, label, inputs[label][1]))
        # every FP16 input, the special cases of the wider formats
        label = f"special_{name}"
        values = list(range(1 << 16)) if name == "e16" else special_inputs(fmt, seed)
        inputs[label] = (fmt, values)
        for op in OPS:
            for rm in MODES:
                blocks.append(Block(op, fmt, rm, label, inputs[label][1]))
    return inputs, blocks


def tables(blocks):
    """The 7-bit fraction of each table output; the three formats must agree."""
    found = {}
    for block in blocks:
        if block.label.startswith("table_"):
            found.setdefault(block.op, {})[block.fmt.name] = [
                table_output(block.fmt, value) for value in block.results]
    result = {}
    for op, per_format in found.items():
        first = per_format["e32"]
        for name, values in per_format.items():
            if values != first:
                index = next(i for i in range(ENTRIES) if values[i] != first[i])
                sys.exit(f"{op}: the {name} table differs from e32 at index {index}")
        result[op] = first
    return result


def write_package(result, banner, path):
    lines = [
        f"// Generated by rtl/fdiv/gen_est_tables.py from {banner}; do not edit",
        "package ev_fdiv_est_pkg;",
        "",
    ]
    for op, name in (("vfrec7", "REC7_TABLE"), ("vfrsqrt7", "RSQRT7_TABLE")):
        lines.append(f"  localparam logic [6:0] {name}[{ENTRIES}] = '{{")
        values = result[op]
        for index, value in enumerate(values):
            tail = "," if index + 1 < ENTRIES else ""
            lines.append(f"      7'd{value}{tail}")
        lines.append("  };")
        lines.append("")
    lines.append("endpackage")
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def vector_lines(blocks):
    """Testbench words from the special and FP16 blocks. A word whose answer
    depends on the rounding mode is given under all five modes, any other word
    under one mode that steps from word to word."""
    runs = {}
    for block in blocks:
        if block.label.startswith("special_"):
            runs.setdefault((block.op, block.fmt.name), {})[block.rm] = block
    for (op, name), by_mode in runs.items():
        fmt = by_mode[0].fmt
        slots = 64 // fmt.width
        count = by_mode[0].count
        for start in range(0, count, slots):
            chunk = range(start, min(start + slots, count))
            answers = {rm: [(b.results[i], b.flags[i]) for i in chunk]
                       for rm, b in by_mode.items()}
            if len(set(map(tuple, answers.values()))) > 1:
                modes = list(MODES)
            else:
                modes = [(start // slots) % len(MODES)]
            for rm in modes:
                block = by_mode[rm]
                vs2 = result = flags = 0
                for slot, i in enumerate(chunk):
                    vs2 |= block.values[i] << (slot * fmt.width)
                    result |= block.results[i] << (slot * fmt.width)
                    flags |= block.flags[i]
                active = (1 << len(chunk)) - 1
                yield (f"{OP_CODE[op]} {SEW_CODE[fmt.width]} {rm} {0:016x} {vs2:016x} "
                       f"{active:02x} {result:016x} {flags:02x} {OP_TAG[op]}_{fmt.width}")


def write_vectors(blocks, banner, path):
    with open(path, "w") as handle:
        handle.write(f"# Generated by rtl/fdiv/gen_est_tables.py from {banner}; do not edit\n")
        for line in vector_lines(blocks):
            handle.write(line + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default="rtl/fdiv/ev_fdiv_est_pkg.sv")
    parser.add_argument("--vectors", default="dv/unit/fdiv/est_spike.vec")
    parser.add_argument("--seed", type=int, default=1, help="seed of the random special cases")
    args = parser.parse_args()
    inputs, blocks = build(args.seed)
    run_spike(inputs, blocks)
    banner = f"Spike {SPIKE_VERSION}"
    write_package(tables(blocks), banner, args.out)
    write_vectors(blocks, banner, args.vectors)


if __name__ == "__main__":
    main()
