#!/usr/bin/env python3
"""Builds the RVV test programs, runs them on QEMU user mode and writes their vector traces."""
import argparse
import pathlib
import re
import struct
import subprocess
import sys

GCC = "riscv64-unknown-elf-gcc"
OBJDUMP = "riscv64-unknown-elf-objdump"
QEMU = "qemu-riscv64"
QEMU_CPU = "rv64,v=true,vlen=512,elen=64,zvfh=true"
CFLAGS = ["-march=rv64gcv_zvfh", "-mabi=lp64d", "-nostdlib", "-static", "-mno-relax",
          "-Wl,--no-relax"]
VLENB = 64
OBUF_BYTES = 2048
ROW_BYTES = 32
VECTOR_CSRS = {0x008: "vstart", 0xC20: "vl", 0xC21: "vtype", 0xC22: "vlenb"}


def run(cmd, **kwargs):
    result = subprocess.run(cmd, capture_output=True, **kwargs)
    if result.returncode != 0:
        sys.exit(f"{' '.join(map(str, cmd))} failed ({result.returncode}):\n"
                 f"{result.stderr.decode(errors='replace')}")
    return result


def read_segments(elf):
    """Loadable, writable segments of an ELF64 file as (address, bytes)."""
    data = elf.read_bytes()
    phoff, = struct.unpack_from("<Q", data, 0x20)
    phentsize, phnum = struct.unpack_from("<HH", data, 0x36)
    segments = []
    for index in range(phnum):
        kind, flags, offset, vaddr, _, filesz, memsz, _ = struct.unpack_from(
            "<IIQQQQQQ", data, phoff + index * phentsize)
        if kind == 1 and flags & 2:
            segments.append((vaddr, data[offset:offset + filesz] + bytes(memsz - filesz)))
    return segments


def read_symbol(elf, name):
    out = run(["riscv64-unknown-elf-nm", str(elf)]).stdout.decode()
    for line in out.splitlines():
        parts = line.split()
        if len(parts) == 3 and parts[2] == name:
            return int(parts[0], 16)
    sys.exit(f"{elf}: no symbol {name}")


def disassemble(elf):
    """pc -> (instruction word, disassembly)."""
    out = run([OBJDUMP, "-d", str(elf)]).stdout.decode()
    table = {}
    for line in out.splitlines():
        match = re.match(r"\s*([0-9a-f]+):\s+([0-9a-f]+)\s+(.*)", line)
        if match:
            text = " ".join(match.group(3).split("#")[0].split())
            table[int(match.group(1), 16)] = (int(match.group(2), 16), text)
    return table


def parse_states(log):
    """Architectural state before every executed instruction, from -d cpu,fpu,vpu."""
    states = []
    state = None
    for line in log.splitlines():
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "pc":
            state = {"x": [0] * 32, "f": [0] * 32, "v": [0] * 32}
            state["pc"] = int(fields[1], 16)
            states.append(state)
        elif state is None:
            continue
        elif re.match(r"[xf]\d+/", fields[0]):
            for name, value in zip(fields[0::2], fields[1::2]):
                kind, number = name[0], int(name[1:].split("/")[0])
                state[kind][number] = int(value, 16)
        elif re.fullmatch(r"v\d+", fields[0]):
            state["v"][int(fields[0][1:])] = int(fields[1], 16)
        elif fields[0] in ("fcsr", "vstart", "vxsat", "vxrm", "vcsr", "vl", "vtype", "vlenb"):
            state[fields[0]] = int(fields[1], 16)
    return states


def is_vector(insn):
    opcode = insn & 0x7F
    funct3 = (insn >> 12) & 7
    if opcode == 0x57:
        return True
    if opcode in (0x07, 0x27):
        return funct3 in (0, 5, 6, 7)
    if opcode == 0x73 and funct3 not in (0, 4):
        return (insn >> 20) in VECTOR_CSRS
    return False


def is_store(insn):
    return insn & 0x7F == 0x27


def response_value(insn, before, after):
    """Value of the instruction's RESP_VALUE response, or None."""
    opcode, funct3, rd = insn & 0x7F, (insn >> 12) & 7, (insn >> 7) & 31
    funct6 = insn >> 26
    if opcode == 0x73:
        return before[VECTOR_CSRS[insn >> 20]]
    if opcode == 0x57 and funct3 == 7:
        return after["vl"]
    if opcode == 0x57 and funct3 == 2 and funct6 == 0x10 and rd != 0:
        return after["x"][rd]
    if opcode == 0x57 and funct3 == 1 and funct6 == 0x10:
        return after["f"][rd]
    return None


def reg_byte(state, reg, offset):
    """Byte offset of a register group starting at reg."""
    reg += offset // VLENB
    return (state["v"][reg % 32] >> (8 * (offset % VLENB))) & 0xFF


def store_bytes(insn, state):
    """Bytes a vector store writes, as {address: value}, from the state before it."""
    width = (insn >> 12) & 7
    eew = {0: 1, 5: 2, 6: 4, 7: 8}[width]
    vs3 = (insn >> 7) & 31
    rs1, rs2 = (insn >> 15) & 31, (insn >> 20) & 31
    vm = (insn >> 25) & 1
    mop = (insn >> 26) & 3
    nf = ((insn >> 29) & 7) + 1
    base, stride = state["x"][rs1], state["x"][rs2]
    vl, vstart, vtype = state["vl"], state["vstart"], state["vtype"]
    sew = 1 << ((vtype >> 3) & 7)
    lmul_code = vtype & 7
    lmul = 2 ** lmul_code if lmul_code < 4 else 2.0 ** (lmul_code - 8)
    written = {}

    def active(element):
        return vm or (state["v"][0] >> element) & 1

    def put(address, reg, offset, size):
        for k in range(size):
            written[(address + k) & (2**64 - 1)] = reg_byte(state, reg, offset + k)

    if mop == 0 and rs2 == 8:
        for element in range(vstart, nf * VLENB // eew):
            put(base + element * eew, vs3, element * eew, eew)
    elif mop == 0 and rs2 == 11:
        for element in range(vstart, (vl + 7) // 8):
            put(base + element, vs3, element, 1)
    elif mop in (0, 2):
        if mop == 0 and rs2 != 0:
            raise ValueError(f"store form {insn:08x} is not modelled")
        emul_regs = max(1, int(eew * lmul / sew))
        step = nf * eew if mop == 0 else stride
        for element in range(vstart, vl):
            if active(element):
                for field in range(nf):
                    put(base + element * step + field * eew, vs3 + field * emul_regs,
                        element * eew, eew)
    else:
        data_regs = max(1, int(lmul))
        for element in range(vstart, vl):
            if active(element):
                offset = 0
                for k in range(eew):
                    offset |= reg_byte(state, rs2, element * eew + k) << (8 * k)
                for field in range(nf):
                    put(base + offset + field * sew, vs3 + field * data_regs,
                        element * sew, sew)
    return written


def runs(byte_map):
    """Contiguous runs of a {address: value} map, as (address, bytes)."""
    result = []
    for address in sorted(byte_map):
        if result and result[-1][0] + len(result[-1][1]) == address:
            result[-1][1].append(byte_map[address])
        else:
            result.append((address, [byte_map[address]]))
    return result


def trace_program(source, build, includes):
    name = source.stem
    elf = build / f"{name}.elf"
    run([GCC, *CFLAGS, "-I", str(includes), "-o", str(elf), str(source)])
    log = build / f"{name}.qemu.log"
    result = run([QEMU, "-cpu", QEMU_CPU, "-one-insn-per-tb", "-d", "cpu,fpu,vpu,nochain",
                  "-D", str(log), str(elf)])
    snapshots = result.stdout
    if len(snapshots) % OBUF_BYTES:
        sys.exit(f"{name}: output is not a whole number of store snapshots")
    states = parse_states(log.read_text())
    code = disassemble(elf)
    segments = read_segments(elf)
    obuf = read_symbol(elf, "obuf")

    memory = {}
    for address, data in segments:
        for k, value in enumerate(data):
            memory[address + k] = value

    lines = [f"# generated by dv/tests/gen_traces.py (make traces) from dv/tests/cases/{source.name}"
             f" on QEMU user mode, -cpu {QEMU_CPU}"]
    for address, data in segments:
        for offset in range(0, len(data), ROW_BYTES):
            lines.append(f"mem 0x{address + offset:x} {data[offset:offset + ROW_BYTES].hex()}")

    snapshot_index = 0
    vector_count = 0
    for before, after in zip(states, states[1:]):
        pc = before["pc"]
        if pc not in code:
            sys.exit(f"{name}: no disassembly at pc {pc:x}")
        insn, text = code[pc]
        if not is_vector(insn):
            continue
        vector_count += 1
        rs1, rs2 = (insn >> 15) & 31, (insn >> 20) & 31
        opfvf = insn & 0x7F == 0x57 and (insn >> 12) & 7 == 5
        rs1_value = before["f"][rs1] if opfvf else before["x"][rs1]
        fields = [f"0x{insn:08x}", f"0x{rs1_value:x}", f"0x{before['x'][rs2]:x}",
                  str((before["fcsr"] >> 5) & 7), str(before["vxrm"])]
        value = response_value(insn, before, after)
        if value is not None:
            fields.append(f"x=0x{value:x}")
        for reg in range(32):
            if after["v"][reg] != before["v"][reg]:
                fields.append(f"v{reg}={after['v'][reg]:0{2 * VLENB}x}")
        if is_store(insn):
            written = store_bytes(insn, before)
            if snapshot_index * OBUF_BYTES >= len(snapshots):
                sys.exit(f"{name}: store at {pc:x} has no snapshot (SNAP missing)")
            image = snapshots[snapshot_index * OBUF_BYTES:(snapshot_index + 1) * OBUF_BYTES]
            snapshot_index += 1
            for address, byte in written.items():
                if not obuf <= address < obuf + OBUF_BYTES:
                    sys.exit(f"{name}: store at {pc:x} writes {address:x} outside obuf")
                memory[address] = byte
            for k in range(OBUF_BYTES):
                if image[k] != memory[obuf + k]:
                    sys.exit(f"{name}: store at {pc:x}: byte {obuf + k:x} is {image[k]:02x} "
                             f"in QEMU and {memory[obuf + k]:02x} in the store model")
            for address, data in runs(written):
                fields.append(f"m0x{address:x}={bytes(data).hex()}")
        lines.append(" ".join(fields) + f"  # {pc:x}: {text}, fflags after {after['fcsr'] & 0x1f:02x}")
    if snapshot_index * OBUF_BYTES != len(snapshots):
        sys.exit(f"{name}: {len(snapshots) // OBUF_BYTES} snapshots for {snapshot_index} stores")
    lines.append(f"# end of trace, {vector_count} vector instructions")
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--cases", default="dv/tests/cases")
    parser.add_argument("--out", default="dv/tests/traces")
    parser.add_argument("--build", default="build/traces")
    parser.add_argument("programs", nargs="*")
    args = parser.parse_args()
    cases = pathlib.Path(args.cases)
    build = pathlib.Path(args.build)
    out = pathlib.Path(args.out)
    build.mkdir(parents=True, exist_ok=True)
    out.mkdir(parents=True, exist_ok=True)
    sources = [cases / p for p in args.programs] if args.programs else sorted(cases.glob("*.S"))
    if not sources:
        sys.exit(f"no programs in {cases}")
    for source in sources:
        lines = trace_program(source, build, cases)
        (out / f"{source.stem}.trace").write_text("\n".join(lines) + "\n")
        count = sum(1 for line in lines if line.startswith("0x"))
        print(f"{source.stem}: {count} vector instructions")


if __name__ == "__main__":
    main()
