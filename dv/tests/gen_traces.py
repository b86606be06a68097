#!/usr/bin/env python3
"""Builds the RVV test programs bare-metal, runs them on Spike with --log-commits and writes
their vector traces."""
import argparse
import importlib.metadata
import os
import pathlib
import re
import struct
import subprocess
import sys

GCC = "riscv64-unknown-elf-gcc"
OBJDUMP = "riscv64-unknown-elf-objdump"
NM = "riscv64-unknown-elf-nm"
SPIKE_PACKAGE = "spike"
SPIKE_VERSION = "0.0.5.dev20"
# VLEN 512 (zvl512b), ELEN 64 with double-precision vectors (zve64d), half-precision vectors
# (zvfh), and misaligned elements accessed rather than trapped (zicclsm), as the design does
SPIKE_ISA = "rv64gcv_zvl512b_zve64d_zvfh_zicclsm"
# one MiB at the link address of the programs
SPIKE_MEMORY = "0x10000:0x100000"
CFLAGS = ["-march=rv64gcv_zvfh", "-mabi=lp64d", "-nostdlib", "-nostartfiles", "-static",
          "-mno-relax", "-Wl,--no-relax"]
START_FILE = "ev_start.S"
LINK_SCRIPT = "ev_test.ld"
VLENB = 64
OBUF_BYTES = 2048
ROW_BYTES = 32
VECTOR_CSRS = {0x008: "vstart", 0xC20: "vl", 0xC21: "vtype", 0xC22: "vlenb"}
SHF_WRITE, SHF_ALLOC, SHT_NOBITS = 1, 2, 8
EXIT_TRAP_BASE = 64


def run(cmd, **kwargs):
    result = subprocess.run(cmd, capture_output=True, **kwargs)
    if result.returncode != 0:
        sys.exit(f"{' '.join(map(str, cmd))} failed ({result.returncode}):\n"
                 f"{result.stderr.decode(errors='replace')}")
    return result


def spike_command():
    """The Spike executable of the pinned package and the environment it runs in."""
    try:
        version = importlib.metadata.version(SPIKE_PACKAGE)
    except importlib.metadata.PackageNotFoundError:
        sys.exit(f"Python package {SPIKE_PACKAGE}=={SPIKE_VERSION} is not installed (make traces "
                 "installs it)")
    if version != SPIKE_VERSION:
        sys.exit(f"Python package {SPIKE_PACKAGE} is version {version}, the flow needs "
                 f"{SPIKE_VERSION}")
    import riscv
    data = pathlib.Path(riscv.__file__).parent / "data"
    binary = data / "bin" / "spike"
    if not binary.is_file():
        sys.exit(f"no Spike executable in the {SPIKE_PACKAGE} package ({binary})")
    env = dict(os.environ)
    env["LD_LIBRARY_PATH"] = os.pathsep.join(
        p for p in (str(data / "lib"), env.get("LD_LIBRARY_PATH", "")) if p)
    banner = subprocess.run([str(binary), "--help"], capture_output=True, env=env)
    text = (banner.stdout + banner.stderr).decode(errors="replace")
    match = re.search(r"Spike RISC-V ISA Simulator (\S+)", text)
    if not match or not match.group(1).startswith(SPIKE_VERSION):
        sys.exit(f"{binary} does not print the Spike {SPIKE_VERSION} banner")
    return binary, env, match.group(1)


def read_sections(elf):
    """Allocated, writable sections of an ELF64 file as (name, address, bytes)."""
    data = elf.read_bytes()
    shoff, = struct.unpack_from("<Q", data, 0x28)
    shentsize, shnum, shstrndx = struct.unpack_from("<HHH", data, 0x3A)
    headers = [struct.unpack_from("<IIQQQQIIQQ", data, shoff + k * shentsize) for k in range(shnum)]
    names = headers[shstrndx][4]
    sections = []
    for name, kind, flags, address, offset, size, *_ in headers:
        title = data[names + name:data.index(b"\0", names + name)].decode()
        if flags & SHF_ALLOC and flags & SHF_WRITE and size and title != ".tohost":
            content = bytes(size) if kind == SHT_NOBITS else data[offset:offset + size]
            sections.append((title, address, content))
    return sections


def read_symbols(elf):
    out = run([NM, str(elf)]).stdout.decode()
    symbols = {}
    for line in out.splitlines():
        parts = line.split()
        if len(parts) == 3:
            symbols[parts[2]] = int(parts[0], 16)
    return symbols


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


COMMIT = re.compile(r"core\s+\d+:\s+\d+\s+0x([0-9a-f]+)\s+\(0x([0-9a-f]+)\)(.*)")


def parse_commits(log, name):
    """Spike's commit log as a list of (pc, instruction word, writes), where writes holds
    x, f and v register values, CSR values by name and the stored bytes."""
    commits = []
    for number, line in enumerate(log.splitlines(), 1):
        if not line.strip():
            continue
        match = COMMIT.fullmatch(line.strip())
        if not match:
            sys.exit(f"{name}: Spike log line {number} is not a commit: {line}")
        tokens = match.group(3).split()
        writes = {"x": {}, "f": {}, "v": {}, "csr": {}, "store": {}}
        k = 0
        while k < len(tokens):
            token = tokens[k]
            if token == "mem":
                address = int(tokens[k + 1], 16)
                k += 2
                if k < len(tokens) and tokens[k].startswith("0x"):
                    digits = tokens[k][2:]
                    value = int(digits, 16)
                    for byte in range(len(digits) // 2):
                        writes["store"][address + byte] = (value >> (8 * byte)) & 0xFF
                    k += 1
                continue
            if re.fullmatch(r"(e\d+|mf?\d+|l\d+)", token):
                k += 1
                continue
            kind = re.fullmatch(r"([xfv])(\d+)|c\d+_(\w+)", token)
            if not kind or k + 1 >= len(tokens) or not tokens[k + 1].startswith("0x"):
                sys.exit(f"{name}: Spike log line {number}: unparsed field {token}")
            value = int(tokens[k + 1], 16)
            if kind.group(1):
                if kind.group(1) == "v" and len(tokens[k + 1]) != 2 + 2 * VLENB:
                    sys.exit(f"{name}: Spike log line {number}: {token} is not {VLENB} bytes, "
                             "so Spike did not run at VLEN 512")
                writes[kind.group(1)][int(kind.group(2))] = value
            else:
                writes["csr"][kind.group(3)] = value
            k += 2
        commits.append((int(match.group(1), 16), int(match.group(2), 16), writes))
    return commits


def apply_csrs(state, csrs):
    for csr, value in csrs.items():
        if csr == "fcsr":
            state["fflags"], state["frm"] = value & 0x1F, (value >> 5) & 7
        elif csr == "vcsr":
            state["vxsat"], state["vxrm"] = value & 1, (value >> 1) & 3
        elif csr in ("fflags", "frm", "vxsat", "vxrm", "vl", "vtype", "vstart"):
            state[csr] = value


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


def lmul_of(vtype):
    code = vtype & 7
    return 2 ** code if code < 4 else 2.0 ** (code - 8)


def destination_registers(insn, vtype):
    """Registers an OP-V instruction may write: one for a mask result, 2 * LMUL when widening."""
    funct3, funct6, vd = (insn >> 12) & 7, insn >> 26, (insn >> 7) & 31
    mask_result = (funct6 in (0x11, 0x13) or 0x18 <= funct6 <= 0x1F) and funct3 != 7
    if mask_result:
        return [vd]
    count = max(1, int(lmul_of(vtype)))
    if funct3 in (1, 2, 5, 6) and funct6 >= 0x30:
        count *= 2
    return [(vd + k) % 32 for k in range(count)]


def full_group_write(insn, state):
    """True when a whole-register load or move, or an unmasked integer or FP operation, move or
    merge writes every element of its destination group, so that Spike's value of the group no
    longer depends on what it held."""
    funct3, funct6 = (insn >> 12) & 7, insn >> 26
    if state["vstart"]:
        return False
    whole_load = insn & 0x7F == 0x07 and (insn >> 20) & 31 == 8 and (insn >> 26) & 3 == 0
    whole_move = insn & 0x7F == 0x57 and funct3 == 3 and funct6 == 0x27
    if whole_load or whole_move:
        return True
    if insn & 0x7F != 0x57 or not (insn >> 25) & 1:
        return False
    integer = funct3 in (0, 3, 4) and (funct6 <= 0x0B or funct6 == 0x17)
    floating = funct3 in (1, 5) and funct6 in (0x00, 0x02, 0x04, 0x06, 0x08, 0x09, 0x0A, 0x17)
    if not (integer or floating):
        return False
    sew = 8 << ((state["vtype"] >> 3) & 7)
    return state["vl"] * sew == lmul_of(state["vtype"]) * VLENB * 8


def runs(byte_map):
    """Contiguous runs of a {address: value} map, as (address, bytes)."""
    result = []
    for address in sorted(byte_map):
        if result and result[-1][0] + len(result[-1][1]) == address:
            result[-1][1].append(byte_map[address])
        else:
            result.append((address, [byte_map[address]]))
    return result


def trace_fields(insn, before, after):
    """Instruction word, rs1, rs2, frm, vxrm and the response value of a trace line."""
    rs1, rs2 = (insn >> 15) & 31, (insn >> 20) & 31
    opfvf = insn & 0x7F == 0x57 and (insn >> 12) & 7 == 5
    rs1_value = before["f"][rs1] if opfvf else before["x"][rs1]
    fields = [f"0x{insn:08x}", f"0x{rs1_value:x}", f"0x{before['x'][rs2]:x}",
              str(before["frm"]), str(before["vxrm"])]
    value = response_value(insn, before, after) if after else None
    if value is not None:
        fields.append(f"x=0x{value:x}")
    return " ".join(fields)


def build_program(source, build, cases):
    elf = build / f"{source.stem}.elf"
    run([GCC, *CFLAGS, "-I", str(cases), "-T", str(cases / LINK_SCRIPT), "-o", str(elf),
         str(cases / START_FILE), str(source)])
    return elf


def trace_program(source, build, cases, spike):
    name = source.stem
    binary, env, _ = spike
    elf = build_program(source, build, cases)
    log = build / f"{name}.spike.log"
    with open(log, "w") as out:
        result = subprocess.run([str(binary), f"--isa={SPIKE_ISA}", f"-m{SPIKE_MEMORY}",
                                 "--log-commits", str(elf)], stdout=subprocess.PIPE,
                                stderr=out, env=env, timeout=600)
    if result.returncode >= EXIT_TRAP_BASE:
        sys.exit(f"{name}: trap on Spike, mcause {result.returncode - EXIT_TRAP_BASE} (log {log})")
    if result.returncode != 0:
        sys.exit(f"{name}: Spike stopped with exit code {result.returncode} (log {log})")
    commits = parse_commits(log.read_text(), name)
    code = disassemble(elf)
    symbols = read_symbols(elf)
    sections = read_sections(elf)
    obuf = symbols["obuf"]

    checked = [w["x"].get(5) for pc, _, w in commits if pc == symbols["vlenb_check"]]
    if checked != [VLENB]:
        sys.exit(f"{name}: vlenb read {checked} on Spike, expected [{VLENB}] (VLEN 512)")

    lines = [f"# generated by dv/tests/gen_traces.py (make traces) from dv/tests/cases/{source.name}"
             f" on Spike {SPIKE_VERSION} (Python package {SPIKE_PACKAGE}), --isa={SPIKE_ISA}"]
    for _, address, data in sections:
        for offset in range(0, len(data), ROW_BYTES):
            lines.append(f"mem 0x{address + offset:x} {data[offset:offset + ROW_BYTES].hex()}")

    state = {"x": [0] * 32, "f": [0] * 32, "v": [0] * 32, "fflags": 0, "frm": 0, "vxsat": 0,
             "vxrm": 0, "vl": 0, "vtype": 1 << 63, "vstart": 0, "vlenb": VLENB}
    traced = False
    vector_count = 0
    trap_state = None
    stale = set()
    for pc, insn, writes in commits:
        before = {key: list(value) if isinstance(value, list) else value
                  for key, value in state.items()}
        if pc == symbols["trap"]:
            trap_state = before
        for kind in "xfv":
            for reg, value in writes[kind].items():
                state[kind][reg] = value
        state["x"][0] = 0
        apply_csrs(state, writes["csr"])
        if pc == symbols["test_main"]:
            traced = True
        if pc == symbols["test_pass"]:
            break
        if pc == symbols["trap_mepc"]:
            # Spike refused a vector instruction under a nonzero vstart
            skipped = state["x"][6]
            if skipped not in code or code[skipped][0] & 0x7F != 0x57 or (code[skipped][0] >> 12) & 7 == 7:
                sys.exit(f"{name}: Spike skipped {skipped:x}, which is no vector arithmetic instruction")
            skipped_insn, text = code[skipped]
            vector_count += 1
            lines.append(trace_fields(skipped_insn, trap_state, None) +
                         f"  # {skipped:x}: {text}, not run on Spike (illegal with vstart "
                         f"{trap_state['vstart']})")
            stale.update(destination_registers(skipped_insn, trap_state["vtype"]))
            continue
        if not traced or pc < symbols["test_main"] or not is_vector(insn):
            if writes["store"] and not is_vector(insn) and obuf <= min(writes["store"]) < obuf + OBUF_BYTES:
                sys.exit(f"{name}: scalar store into obuf at {pc:x}")
            continue
        if pc not in code or code[pc][0] != insn:
            sys.exit(f"{name}: Spike ran 0x{insn:08x} at {pc:x}, which the disassembly does not show")
        text = code[pc][1]
        vector_count += 1
        fields = [trace_fields(insn, before, state)]
        for reg in sorted(writes["v"]):
            if reg in stale and not full_group_write(insn, before):
                sys.exit(f"{name}: {pc:x} ({text}) writes part of v{reg}, whose value on Spike "
                         "differs since an instruction it skipped; write the whole register first")
            stale.discard(reg)
            fields.append(f"v{reg}={state['v'][reg]:0{2 * VLENB}x}")
        for address, data in runs(writes["store"]):
            if not (obuf <= address and address + len(data) <= obuf + OBUF_BYTES):
                sys.exit(f"{name}: store at {pc:x} writes {address:x} outside obuf")
            fields.append(f"m0x{address:x}={bytes(data).hex()}")
        lines.append(" ".join(fields) + f"  # {pc:x}: {text}, vxsat {before['vxsat']} to "
                     f"{state['vxsat']}, fflags {before['fflags']:02x} to {state['fflags']:02x}")
    else:
        sys.exit(f"{name}: the Spike log ends before test_pass")
    if vector_count == 0:
        sys.exit(f"{name}: no vector instruction ran")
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
    spike = spike_command()
    if args.programs:
        sources = [cases / p for p in args.programs]
    else:
        sources = sorted(p for p in cases.glob("*.S") if p.name != START_FILE)
    if not sources:
        sys.exit(f"no programs in {cases}")
    for source in sources:
        lines = trace_program(source, build, cases, spike)
        (out / f"{source.stem}.trace").write_text("\n".join(lines) + "\n")
        count = sum(1 for line in lines if line.startswith("0x"))
        print(f"{source.stem}: {count} vector instructions")


if __name__ == "__main__":
    main()
