#!/usr/bin/env python3
"""Writes ev_red test cases with their expected vd[0] and fflags. FP adds come
from SoftFloat, the rest from Python integers, and the association order of
the unordered sums follows the Reductions section of the interface
specification.

Line format (hex words, rows as 256-bit numbers):
op widen sew lmul vm vl frm vd vs1 vs2 write result fflags active v0_0 v0_1 vs1_row row0..row15
"""
import argparse
import random

import softfloatpy as sf

RED_OP = {"sum": 0, "maxu": 1, "max": 2, "minu": 3, "min": 4, "and": 5, "or": 6, "xor": 7,
          "sumu": 8, "fusum": 9, "fosum": 10, "fmax": 11, "fmin": 12}
# name: (ev_pkg op, widen)
INSTRS = {
    "vredsum": ("sum", 0), "vredmaxu": ("maxu", 0), "vredmax": ("max", 0),
    "vredminu": ("minu", 0), "vredmin": ("min", 0), "vredand": ("and", 0),
    "vredor": ("or", 0), "vredxor": ("xor", 0), "vwredsumu": ("sumu", 1),
    "vwredsum": ("sum", 1), "vfredusum": ("fusum", 0), "vfwredusum": ("fusum", 1),
    "vfredosum": ("fosum", 0), "vfwredosum": ("fosum", 1), "vfredmax": ("fmax", 0),
    "vfredmin": ("fmin", 0),
}
SEW_CODE = {8: 0, 16: 1, 32: 2, 64: 3}
LMULS = {1: 0, 2: 1, 4: 2, 8: 3, "1/8": 5, "1/4": 6, "1/2": 7}
LMUL_VALUE = {1: 1, 2: 2, 4: 4, 8: 8, "1/8": 0.125, "1/4": 0.25, "1/2": 0.5}
SF_TYPE = {16: sf.Float16, 32: sf.Float32, 64: sf.Float64}
EXP_BITS = {16: 5, 32: 8, 64: 11}
VLEN = 512
ROW_BITS = 256


# FP helpers on raw bits
def fields(width, bits):
    exp_bits = EXP_BITS[width]
    frac_bits = width - exp_bits - 1
    return bits >> (width - 1), (bits >> frac_bits) & ((1 << exp_bits) - 1), \
        bits & ((1 << frac_bits) - 1)


def is_nan(width, bits):
    _, exp, frac = fields(width, bits)
    return exp == (1 << EXP_BITS[width]) - 1 and frac != 0


def is_snan(width, bits):
    frac_bits = width - EXP_BITS[width] - 1
    return is_nan(width, bits) and not (bits >> (frac_bits - 1)) & 1


def canonical_nan(width):
    frac_bits = width - EXP_BITS[width] - 1
    return (((1 << EXP_BITS[width]) - 1) << frac_bits) | (1 << (frac_bits - 1))


def to_sf(width, bits):
    return SF_TYPE[width].from_bytes(bits.to_bytes(width // 8, "big"))


def from_sf(value):
    return int.from_bytes(value.to_bytes(), "big")


def fp_add(width, x, y, rm):
    sf.set_rounding_mode(sf.RoundingMode(rm))
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    sf.set_exception_flags(0)
    result = getattr(sf, f"f{width}_add")(to_sf(width, x), to_sf(width, y))
    return from_sf(result), int(sf.get_exception_flags()) & 0x1F


def widen(width, bits):
    """Exact conversion to twice the width; a NaN keeps its kind and payload."""
    wide = 2 * width
    sign, _, frac = fields(width, bits)
    if is_nan(width, bits):
        shift = (wide - EXP_BITS[wide] - 1) - (width - EXP_BITS[width] - 1)
        return (sign << (wide - 1)) | (((1 << EXP_BITS[wide]) - 1) << (wide - EXP_BITS[wide] - 1)) \
            | (frac << shift)
    sf.set_exception_flags(0)
    return from_sf(getattr(sf, f"f{width}_to_f{wide}")(to_sf(width, bits)))


def order_key(width, bits):
    return (~bits & ((1 << width) - 1)) if bits >> (width - 1) else bits | (1 << (width - 1))


def fp_minmax(width, x, y, is_max):
    if is_nan(width, x) and is_nan(width, y):
        return canonical_nan(width)
    if is_nan(width, x):
        return y
    if is_nan(width, y):
        return x
    above = order_key(width, x) > order_key(width, y)
    return (x if above else y) if is_max else (y if above else x)


# Reference of one reduction
def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def reference(op, wide, sew, lmul, vm, vl, frm, regs, vs1, vs2):
    """Returns (write, result, fflags, active count)."""
    rows = 1 if LMUL_VALUE[lmul] < 1 else 2 * LMUL_VALUE[lmul]
    group = 0
    for r in range(max(1, int(LMUL_VALUE[lmul]))):
        group |= regs[vs2 + r] << (r * VLEN)
    count = int(VLEN * max(1, LMUL_VALUE[lmul]) // sew)
    elems = [(group >> (i * sew)) & ((1 << sew) - 1) for i in range(count)]
    active = [i < vl and (vm or (regs[0] >> i) & 1) for i in range(count)]
    width = 2 * sew if wide else sew
    mask = (1 << width) - 1
    scalar = regs[vs1] & mask
    n_active = sum(active)
    if vl == 0:
        return 0, 0, 0, 0
    if n_active == 0:
        return 1, scalar, 0, 0
    vals = [e for e, a in zip(elems, active) if a]
    if op in ("sum", "sumu", "and", "or", "xor", "maxu", "minu", "max", "min"):
        if wide and op == "sum":
            vals = [signed(v, sew) & mask for v in vals]
        result = scalar
        for v in vals:
            if op in ("sum", "sumu"):
                result = (result + v) & mask
            elif op == "and":
                result &= v
            elif op == "or":
                result |= v
            elif op == "xor":
                result ^= v
            elif op == "maxu":
                result = max(result, v)
            elif op == "minu":
                result = min(result, v)
            elif op == "max":
                result = max(result, v, key=lambda x: signed(x, width))
            else:
                result = min(result, v, key=lambda x: signed(x, width))
        return 1, result, 0, n_active
    if op in ("fmax", "fmin"):
        flags = 16 if any(is_snan(width, v) for v in vals + [scalar]) else 0
        result = scalar
        for v in vals:
            result = fp_minmax(width, result, v, op == "fmax")
        return 1, result, flags, n_active
    leaf = [widen(sew, e) if wide else e for e in elems]
    flags = 0
    if op == "fosum":
        result = scalar
        for v, a in zip(leaf, active):
            if a:
                result, f = fp_add(width, result, v, frm)
                flags |= f
        return 1, result, flags, n_active

    # Unordered tree: rows, then slots, then lanes, then vs1[0]
    def node(x, y):
        nonlocal flags
        if x is None:
            return y
        if y is None:
            return x
        value, f = fp_add(width, x, y, frm)
        flags |= f
        return value

    def tree(values):
        while len(values) > 1:
            values = [node(values[k], values[k + 1]) for k in range(0, len(values), 2)]
        return values[0]

    slots = 64 // sew
    lane_results = []
    for lane in range(4):
        slot_results = []
        for slot in range(slots):
            column = []
            for row in range(rows):
                i = (row * 4 + lane) * slots + slot
                column.append(leaf[i] if i < count and active[i] else None)
            slot_results.append(tree(column))
        lane_results.append(tree(slot_results))
    total = node(node(lane_results[0], lane_results[1]), node(lane_results[2], lane_results[3]))
    if total is None:
        return 1, scalar, 0, n_active
    result, f = fp_add(width, total, scalar, frm)
    return 1, result, flags | f, n_active


# Operand generation
def fp_value(rng, width, style):
    exp_bits = EXP_BITS[width]
    frac_bits = width - exp_bits - 1
    top = (1 << exp_bits) - 1
    sign = rng.getrandbits(1)
    pick = rng.random()
    if style == "special" and pick < 0.5:
        return rng.choice([
            0, 1 << (width - 1), top << frac_bits, (1 << (width - 1)) | (top << frac_bits),
            canonical_nan(width), (top << frac_bits) | 1, (top << frac_bits) | rng.getrandbits(
                frac_bits - 1) | 1, rng.getrandbits(frac_bits) | (sign << (width - 1)),
            ((top - 1) << frac_bits) | ((1 << frac_bits) - 1) | (sign << (width - 1)),
            (1 << frac_bits) | (sign << (width - 1))])
    if style == "cancel":
        exp = (1 << (exp_bits - 1)) + rng.randint(-3, 3)
    elif style == "tiny":
        exp = rng.randint(0, 3)
    elif style == "huge":
        exp = top - 1 - rng.randint(0, 1)
    else:
        exp = rng.randint(1, top - 1)
    return (sign << (width - 1)) | (exp << frac_bits) | rng.getrandbits(frac_bits)


def make_case(rng, name, sew, lmul, style, vl_pick, vm_pick):
    op, wide = INSTRS[name]
    regs_per_group = max(1, int(LMUL_VALUE[lmul]))
    vlmax = int(VLEN * LMUL_VALUE[lmul] // sew)
    vs2 = rng.randrange(0, 32, regs_per_group)
    vs1 = rng.choice([rng.randrange(32), vs2, 0])
    vd = rng.choice([rng.randrange(32), vs2, vs1, 0])
    vm = vm_pick
    if vl_pick == "zero":
        vl = 0
    elif vl_pick == "max":
        vl = vlmax
    else:
        vl = rng.randint(1, vlmax)
    frm = rng.randrange(5)
    regs = [rng.getrandbits(VLEN) for _ in range(32)]
    if style == "nomask":
        regs[0] = 0
    elif rng.random() < 0.5:
        regs[0] = rng.getrandbits(VLEN) & rng.getrandbits(VLEN) if rng.random() < 0.3 \
            else rng.getrandbits(VLEN)
    if op in ("fusum", "fosum", "fmax", "fmin"):
        count = int(VLEN * max(1, LMUL_VALUE[lmul]) // sew)
        group = 0
        base = fp_value(rng, sew, "normal")
        for i in range(count):
            kind = style
            if style == "mixed":
                kind = rng.choice(["normal", "special", "cancel", "tiny", "huge"])
            value = fp_value(rng, sew, kind)
            if style == "cancel" and rng.random() < 0.5:
                value = base ^ (rng.getrandbits(1) << (sew - 1))
            group |= value << (i * sew)
        for r in range(regs_per_group):
            if vs2 + r != 0 or vm:
                regs[vs2 + r] = (group >> (r * VLEN)) & ((1 << VLEN) - 1)
        width = 2 * sew if wide else sew
        if vs1 != vs2 and vs1 != 0:
            regs[vs1] = (regs[vs1] & ~((1 << width) - 1)) | fp_value(
                rng, width, rng.choice(["normal", "special", "cancel", "huge"]))
    write, result, flags, n_active = reference(op, wide, sew, lmul, vm, vl, frm, regs, vs1, vs2)
    rows = []
    for r in range(16):
        reg, half = vs2 + r // 2, r % 2
        row = (regs[reg] >> (half * ROW_BITS)) & ((1 << ROW_BITS) - 1) if reg < 32 else 0
        rows.append(row)
    v0_rows = [regs[0] & ((1 << ROW_BITS) - 1), regs[0] >> ROW_BITS]
    vs1_row = regs[vs1] & ((1 << ROW_BITS) - 1)
    head = [RED_OP[op], wide, SEW_CODE[sew], LMULS[lmul], vm, vl, frm, vd, vs1, vs2, write,
            result, flags, n_active]
    return " ".join(f"{x:x}" for x in head + v0_rows + [vs1_row] + rows)


def legal(name, sew, lmul):
    op, wide = INSTRS[name]
    fp = op.startswith("f")
    if fp and sew == 8:
        return False
    if wide and sew == 64:
        return False
    if LMUL_VALUE[lmul] < 1 and sew > 64 * LMUL_VALUE[lmul]:
        return False
    return True


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=4, help="random cases per combination")
    parser.add_argument("--out", required=True)
    parser.add_argument("--only", help="comma-separated instructions whose cases are written; "
                        "the others are drawn and dropped, so the cases kept are those of a "
                        "whole run")
    args = parser.parse_args()
    only = set(args.only.split(",")) if args.only else set(INSTRS)
    unknown = sorted(only - set(INSTRS))
    if unknown:
        parser.error(f"no such instruction: {', '.join(unknown)}")
    rng = random.Random(args.seed)
    lines = []
    for name in INSTRS:
        start = len(lines)
        for sew in (8, 16, 32, 64):
            for lmul in LMULS:
                if not legal(name, sew, lmul):
                    continue
                # vl of 0, a masked case with no active element, then random cases
                lines.append(make_case(rng, name, sew, lmul, "mixed", "zero", rng.getrandbits(1)))
                lines.append(make_case(rng, name, sew, lmul, "nomask", "random", 0))
                for _ in range(args.count):
                    style = rng.choice(["mixed", "normal", "special", "cancel", "tiny", "huge"])
                    lines.append(make_case(rng, name, sew, lmul, style,
                                           rng.choice(["max", "random"]), rng.getrandbits(1)))
        if name not in only:
            del lines[start:]
    with open(args.out, "w") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
