#!/usr/bin/env python3
"""Writes ev_cvt word vectors with SoftFloat results for the unit testbench."""
import argparse
import random
import sys

import softfloatpy as sf

# cvt_op_e codes of ev_pkg
OP_CODES = {
    "xu.f": 0, "x.f": 1, "rtz.xu.f": 2, "rtz.x.f": 3, "f.xu": 4, "f.x": 5, "f.f": 6,
    "rod.f.f": 7, "sgnj": 8, "sgnjn": 9, "sgnjx": 10, "min": 11, "max": 12, "class": 13,
    "merge": 14, "mv": 15, "feq": 16, "fne": 17, "flt": 18, "fle": 19, "fgt": 20, "fge": 21,
}
SEW_CODES = {8: 0, 16: 1, 32: 2, 64: 3}
FP_WIDTHS = (16, 32, 64)
TO_INT = ("xu.f", "x.f", "rtz.xu.f", "rtz.x.f")
TO_FP = ("f.xu", "f.x")
TWO_OPERAND = ("sgnj", "sgnjn", "sgnjx", "min", "max", "merge", "mv",
               "feq", "fne", "flt", "fle", "fgt", "fge")
COMPARES = ("feq", "fne", "flt", "fle", "fgt", "fge")
FLAG_NV, FLAG_OF, FLAG_UF, FLAG_NX = 0x10, 0x04, 0x02, 0x01
SF_TYPE = {16: sf.Float16, 32: sf.Float32, 64: sf.Float64}
MODES = [sf.RoundingMode(m) for m in range(5)]


class Fmt:
    def __init__(self, width):
        self.width = width
        self.exp_bits = {16: 5, 32: 8, 64: 11}[width]
        self.prec = width - self.exp_bits
        self.bias = (1 << (self.exp_bits - 1)) - 1
        self.emin = 1 - self.bias
        self.emax = self.bias
        self.exp_max = (1 << self.exp_bits) - 1
        self.frac_mask = (1 << (self.prec - 1)) - 1
        self.sign_bit = 1 << (width - 1)
        self.qnan = (self.exp_max << (self.prec - 1)) | (1 << (self.prec - 2))

    def pack(self, sign, biased, frac):
        return (sign << (self.width - 1)) | (biased << (self.prec - 1)) | (frac & self.frac_mask)

    def make(self, sign, exp, sig):
        """Encodes sign * sig * 2^exp, rounded toward zero where it is not exact."""
        if sig <= 0:
            return self.pack(sign, 0, 0)
        lead = exp + sig.bit_length() - 1
        if lead > self.emax:
            return self.pack(sign, self.exp_max - 1, self.frac_mask)
        lsb = max(lead, self.emin) - self.prec + 1
        sig = sig >> (lsb - exp) if exp < lsb else sig << (exp - lsb)
        if lead >= self.emin:
            return self.pack(sign, lead + self.bias, sig)
        return self.pack(sign, 0, sig)

    def is_nan(self, bits):
        return (bits >> (self.prec - 1)) & self.exp_max == self.exp_max and bits & self.frac_mask

    def specials(self):
        top = self.exp_max
        return [0, self.sign_bit, self.pack(0, top, 0), self.pack(1, top, 0), self.qnan,
                self.pack(1, top, self.frac_mask), self.pack(0, top, 1),
                self.pack(1, top, 1 << (self.prec - 3)), self.pack(0, 0, 1), self.pack(1, 0, 1),
                self.pack(0, 0, self.frac_mask), self.pack(1, 1, 0), self.pack(0, top - 1, self.frac_mask),
                self.pack(1, top - 1, self.frac_mask), self.pack(0, self.bias, 0),
                self.pack(1, self.bias, 0), self.pack(0, self.bias - 1, self.frac_mask)]

    def value(self, rng, lead, sign=None):
        """Random value with its leading bit at 2^lead, clamped to the format."""
        sign = rng.getrandbits(1) if sign is None else sign
        lead = max(min(lead, self.emax), self.emin - self.prec + 1)
        if lead >= self.emin:
            return self.pack(sign, lead + self.bias, rng.getrandbits(self.prec - 1))
        bits = lead - (self.emin - self.prec + 1)
        return self.pack(sign, 0, (1 << bits) | rng.getrandbits(bits) if bits else 1)

    def nan(self, rng):
        quiet = rng.getrandbits(1)
        payload = rng.getrandbits(self.prec - 2) | (0 if quiet else 1)
        return self.pack(rng.getrandbits(1), self.exp_max, (quiet << (self.prec - 2)) | payload)


def to_sf(width, bits):
    return SF_TYPE[width].from_bytes(bits.to_bytes(width // 8, "big"))


def from_sf(value):
    return int.from_bytes(value.to_bytes(), "big")


def canonical(fmt, bits):
    return fmt.qnan if fmt.is_nan(bits) else bits


def round_to_odd(src, dst, bits):
    """Narrowing round to odd in exact integer arithmetic, as a second reference."""
    sign = bits >> (src.width - 1)
    biased = (bits >> (src.prec - 1)) & src.exp_max
    frac = bits & src.frac_mask
    if biased == src.exp_max:
        if frac:
            return dst.qnan, FLAG_NV if not frac >> (src.prec - 2) else 0
        return dst.pack(sign, dst.exp_max, 0), 0
    sig = frac | (1 << (src.prec - 1)) if biased else frac
    if sig == 0:
        return dst.pack(sign, 0, 0), 0
    exp = max(biased, 1) - src.bias - src.prec + 1
    lead = exp + sig.bit_length() - 1
    if lead > dst.emax:
        return dst.pack(sign, dst.exp_max - 1, dst.frac_mask), FLAG_OF | FLAG_NX
    # truncate to the destination grid, the subnormal one below the normal range
    lsb = max(lead, dst.emin) - dst.prec + 1
    shift = lsb - exp
    kept = sig >> shift if shift > 0 else sig << -shift
    inexact = shift > 0 and sig & ((1 << shift) - 1) != 0
    if inexact:
        kept |= 1
    # truncation never leaves the binade, so tininess after rounding is lead < emin
    flags = (FLAG_NX | (FLAG_UF if lead < dst.emin else 0)) if inexact else 0
    if lead >= dst.emin:
        return dst.pack(sign, lead + dst.bias, kept), flags
    return dst.pack(sign, 0, kept), flags


class Combo:
    """One operation at one SEW and width arrangement."""

    def __init__(self, op, sew, shape):
        self.op, self.sew, self.shape = op, sew, shape
        self.widen, self.narrow = shape == "w", shape == "n"
        wide = 2 * sew if shape != "p" else sew
        if op in TO_INT:
            self.src_w, self.dst_w = (sew, wide) if self.widen else (wide, sew) if self.narrow else (sew, sew)
        elif op in TO_FP or op in ("f.f", "rod.f.f"):
            self.src_w, self.dst_w = (sew, wide) if self.widen else (wide, sew) if self.narrow else (sew, sew)
        else:
            self.src_w = self.dst_w = sew
        self.slot_w = wide
        self.slots = 64 // (sew if shape == "n" else wide)
        if op in TO_INT + TO_FP + ("f.f", "rod.f.f"):
            self.name = {"p": "vfcvt.", "w": "vfwcvt.", "n": "vfncvt."}[shape] + op + f".e{sew}"
        else:
            self.name = ("vm" if op in COMPARES else "vf") + op + f".e{sew}"
        if op in TO_INT or op in ("f.f", "rod.f.f") or op not in TO_FP:
            self.src_fmt = Fmt(self.src_w)
        if op in TO_FP or op in ("f.f", "rod.f.f"):
            self.dst_fmt = Fmt(self.dst_w)

    # Operand generators, weighted toward the hard cases of each kind
    def fp_operand(self, rng):
        f = self.src_fmt
        kind = rng.random()
        if kind < 0.08:
            return rng.getrandbits(f.width)
        if kind < 0.20:
            return rng.choice(f.specials()) if rng.random() < 0.8 else f.nan(rng)
        if kind < 0.30:
            return f.value(rng, rng.randint(f.emin - f.prec + 1, f.emin))
        if self.op in TO_INT:
            n = self.dst_w
            if kind < 0.50:
                # around the integer limits, with fractions
                base = rng.choice([1 << (n - 1), (1 << (n - 1)) - 1, 1 << n, (1 << n) - 1,
                                   (1 << (n - 1)) + 1, 0, 1, 2]) + rng.randint(-2, 2)
                quarter = rng.randint(-3, 3)
                return f.make(rng.getrandbits(1), -2, max(0, 4 * base + quarter))
            if kind < 0.75:
                # ties and near-ties at the integer point
                lead = rng.randint(-1, min(n + 1, f.prec + 2))
                sig = rng.getrandbits(max(lead, 0) + 1) | (1 << max(lead, 0))
                sig = (sig << 1) | 1
                sig = (sig << 3) + rng.choice([0, 0, 0, 1, -1])
                return f.make(rng.getrandbits(1), -4, sig)
            return f.value(rng, rng.randint(-f.prec, n + 2))
        if self.op in ("f.f", "rod.f.f") and self.narrow:
            d = self.dst_fmt
            if kind < 0.38:
                # all ones just below the smallest normal or at the largest binade, so
                # that rounding decides tininess or overflow
                lead = rng.choice([d.emin - 1, d.emax])
                extra = f.prec - d.prec
                tail = rng.choice([1 << (extra - 1), (1 << (extra - 1)) - 1, (1 << (extra - 1)) + 1,
                                   rng.getrandbits(extra), 0, 1])
                sig = (((1 << d.prec) - 1) << extra) | tail
                return f.make(rng.getrandbits(1), lead - f.prec + 1, sig)
            if kind < 0.45:
                lead = rng.choice([rng.randint(d.emax - 1, d.emax + 1),
                                   rng.randint(d.emin - d.prec - 2, d.emin + 1)])
                return f.value(rng, lead)
            if kind < 0.75:
                # halfway between two destination values, or one source ulp off
                lead = rng.choice([rng.randint(d.emin - d.prec - 1, d.emin),
                                   rng.randint(d.emin, d.emax)])
                keep = max(1, min(d.prec, lead - (d.emin - d.prec + 1) + 1))
                sig = (rng.getrandbits(keep - 1) | (1 << (keep - 1))) << 1 | 1
                extra = f.prec - keep - 1
                sig = (sig << extra) + rng.choice([0, 0, 0, 1, -1])
                return f.make(rng.getrandbits(1), lead - keep - extra, sig)
            return f.value(rng, rng.randint(d.emin - d.prec - 4, d.emax + 4))
        if self.op in ("f.f",):
            return f.value(rng, rng.randint(f.emin - f.prec, f.emax))
        # two-operand and classify ops
        if kind < 0.45:
            return f.value(rng, rng.randint(-4, 4))
        return f.value(rng, rng.randint(f.emin - f.prec, f.emax))

    def int_operand(self, rng):
        n = self.src_w
        d = self.dst_fmt
        kind = rng.random()
        if kind < 0.10:
            value = rng.getrandbits(n)
        elif kind < 0.25:
            value = rng.choice([0, 1, (1 << n) - 1, 1 << (n - 1), (1 << (n - 1)) - 1,
                                (1 << (n - 1)) + 1, (1 << n) - 2, 2]) & ((1 << n) - 1)
        elif kind < 0.60 and n > d.prec:
            # ties: halfway bits below the destination precision
            length = rng.randint(d.prec + 1, n)
            drop = length - d.prec
            sig = rng.getrandbits(d.prec - 1) | (1 << (d.prec - 1))
            value = (sig << drop) | (1 << (drop - 1))
            value += rng.choice([0, 0, 0, 1, -1])
        elif kind < 0.70 and d.width == 16:
            # around the FP16 overflow threshold
            value = 65504 + rng.randint(-40, 40)
        else:
            value = rng.getrandbits(rng.randint(1, n))
        value &= (1 << n) - 1
        if rng.random() < 0.5 and self.op == "f.x":
            value = (-value) & ((1 << n) - 1)
        return value

    def operand(self, rng):
        if self.op in TO_FP:
            return self.int_operand(rng)
        return self.fp_operand(rng)

    def pair(self, rng):
        f = self.src_fmt
        a = self.fp_operand(rng)
        kind = rng.random()
        if kind < 0.15:
            b = a
        elif kind < 0.25:
            b = a ^ f.sign_bit
        elif kind < 0.35:
            b = (a + rng.choice([1, -1])) & ((1 << f.width) - 1)
        elif kind < 0.45:
            b = rng.choice([0, f.sign_bit, f.qnan, f.nan(rng), f.pack(0, f.exp_max, 0)])
        else:
            b = self.fp_operand(rng)
        return (a, b) if rng.random() < 0.5 else (b, a)

    # Expected values
    def convert(self, bits, rm):
        op = self.op
        sf.set_exception_flags(0)
        if op in TO_INT:
            mode = MODES[1] if op.startswith("rtz") else MODES[rm]
            signed = op in ("x.f", "rtz.x.f")
            n = self.dst_w
            inner = 64 if n == 64 else 32
            prefix = f"f{self.src_w}_to_{'i' if signed else 'ui'}{inner}"
            raw = from_sf(getattr(sf, prefix)(to_sf(self.src_w, bits), mode, True))
            flags = int(sf.get_exception_flags())
            value = raw - (1 << inner) if signed and raw >> (inner - 1) else raw
            if n < inner:
                low, high = (-(1 << (n - 1)), (1 << (n - 1)) - 1) if signed else (0, (1 << n) - 1)
                # a clamp to a narrower integer raises invalid and no inexact
                if value > high or value < low:
                    value = high if value > high else low
                    flags = FLAG_NV
            return value & ((1 << n) - 1), flags
        sf.set_rounding_mode(MODES[1] if op == "rod.f.f" else MODES[rm])
        if op in TO_FP:
            n = self.src_w
            signed = op == "f.x"
            value = bits - (1 << n) if signed and bits >> (n - 1) else bits
            inner = 64 if n == 64 else 32
            kind = "i" if signed else "ui"
            arg = getattr(sf, f"Int{inner}" if signed else f"UInt{inner}").from_bytes(
                (value & ((1 << inner) - 1)).to_bytes(inner // 8, "big"))
            result = from_sf(getattr(sf, f"{kind}{inner}_to_f{self.dst_w}")(arg))
            return result, int(sf.get_exception_flags())
        result = from_sf(getattr(sf, f"f{self.src_w}_to_f{self.dst_w}")(to_sf(self.src_w, bits)))
        flags = int(sf.get_exception_flags())
        result = canonical(self.dst_fmt, result)
        if op == "rod.f.f":
            # round to odd: truncate, then set the last bit of an inexact result
            if flags & FLAG_NX:
                result |= 1
            exact = round_to_odd(self.src_fmt, self.dst_fmt, bits)
            if exact != (result, flags):
                sys.exit(f"{self.name}: 0x{bits:x} gives SoftFloat 0x{result:x}/{flags:02x} "
                         f"and integer arithmetic 0x{exact[0]:x}/{exact[1]:02x}")
        return result, flags

    def two(self, a, b, v0):
        """vd = vs2 op vs1 with a = vs2 and b = vs1; returns result, mask bit, flags."""
        f, op, w = self.src_fmt, self.op, self.sew
        mag = f.sign_bit - 1
        if op == "sgnj":
            return (a & mag) | (b & f.sign_bit), 0, 0
        if op == "sgnjn":
            return (a & mag) | (~b & f.sign_bit), 0, 0
        if op == "sgnjx":
            return a ^ (b & f.sign_bit), 0, 0
        if op == "merge":
            return (b if v0 else a), 0, 0
        if op == "mv":
            return b, 0, 0
        x, y = to_sf(w, a), to_sf(w, b)
        sf.set_exception_flags(0)
        if op in ("min", "max"):
            snan = getattr(sf, f"f{w}_is_signaling_nan")
            flags = FLAG_NV if snan(x) or snan(y) else 0
            if f.is_nan(a) and f.is_nan(b):
                return f.qnan, 0, flags
            if f.is_nan(a):
                return b, 0, flags
            if f.is_nan(b):
                return a, 0, flags
            less = getattr(sf, f"f{w}_lt_quiet")(x, y) or (
                getattr(sf, f"f{w}_eq")(x, y) and a >> (w - 1) and not b >> (w - 1))
            return (a if less == (op == "min") else b), 0, flags
        if op in ("feq", "fne"):
            bit = int(getattr(sf, f"f{w}_eq")(x, y))
            bit = bit ^ (op == "fne")
        elif op == "flt":
            bit = int(getattr(sf, f"f{w}_lt")(x, y))
        elif op == "fle":
            bit = int(getattr(sf, f"f{w}_le")(x, y))
        elif op == "fgt":
            bit = int(getattr(sf, f"f{w}_lt")(y, x))
        else:
            bit = int(getattr(sf, f"f{w}_le")(y, x))
        return 0, bit, int(sf.get_exception_flags())

    def classify(self, a):
        f = self.src_fmt
        sign = a >> (f.width - 1)
        biased = (a >> (f.prec - 1)) & f.exp_max
        frac = a & f.frac_mask
        if biased == f.exp_max:
            if frac == 0:
                bit = 0 if sign else 7
            else:
                bit = 9 if frac >> (f.prec - 2) else 8
        elif biased == 0:
            bit = (3 if sign else 4) if frac == 0 else (2 if sign else 5)
        else:
            bit = 1 if sign else 6
        return 1 << bit

    def word(self, rng):
        """One vector line: operands, expected result, mask and per-slot flags."""
        rm = rng.randrange(5)
        vs1 = rng.getrandbits(64)
        vs2 = rng.getrandbits(128)
        v0 = rng.getrandbits(8)
        result, mask, flags = 0, 0, []
        src_step = self.slot_w if self.shape != "p" else self.sew
        dst_step = self.sew if self.shape == "n" else self.slot_w
        for k in range(self.slots):
            src_mask = (1 << self.src_w) - 1
            if self.op == "class":
                a = self.fp_operand(rng)
                value, fl = self.classify(a), 0
                vs2 = (vs2 & ~(src_mask << (k * src_step))) | (a << (k * src_step))
            elif self.op in TWO_OPERAND:
                a, b = self.pair(rng)
                value, bit, fl = self.two(a, b, (v0 >> k) & 1)
                vs2 = (vs2 & ~(src_mask << (k * src_step))) | (a << (k * src_step))
                vs1 = (vs1 & ~(src_mask << (k * src_step))) | (b << (k * src_step))
                mask |= bit << k
            else:
                a = self.operand(rng)
                value, fl = self.convert(a, rm)
                vs2 = (vs2 & ~(src_mask << (k * src_step))) | (a << (k * src_step))
            result |= value << (k * dst_step)
            flags.append(fl & 0x1F)
        flags += [0] * (8 - len(flags))
        return (f"{self.name} {OP_CODES[self.op]} {SEW_CODES[self.sew]} {int(self.widen)} "
                f"{int(self.narrow)} {rm} {vs1:016x} {vs2:032x} {v0:02x} {result:016x} "
                f"{mask:02x} " + " ".join(f"{f:02x}" for f in flags))


def combos():
    """Every operation of the unit that RVV 1.0 with Zvfh allows at ELEN 64."""
    out = []
    for sew in FP_WIDTHS:
        for op in TO_INT + TO_FP:
            out.append(Combo(op, sew, "p"))
    for sew in (8, 16, 32):
        for op in (TO_FP if sew == 8 else TO_INT + TO_FP + ("f.f",)):
            out.append(Combo(op, sew, "w"))
    for sew in (8, 16, 32):
        for op in (TO_INT if sew == 8 else TO_INT + TO_FP + ("f.f", "rod.f.f")):
            out.append(Combo(op, sew, "n"))
    for sew in FP_WIDTHS:
        for op in TWO_OPERAND + ("class",):
            out.append(Combo(op, sew, "p"))
    return out


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--count", type=int, default=1000, help="elements per operation")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--only", help="one operation name, for example vfncvt.rod.f.f.e16")
    parser.add_argument("--list", action="store_true", help="print the operation names")
    parser.add_argument("--out", default="-")
    args = parser.parse_args()
    selected = combos()
    if args.list:
        print(" ".join(c.name for c in selected))
        return
    if args.only:
        selected = [c for c in selected if c.name == args.only]
        if not selected:
            sys.exit(f"unknown operation {args.only}")
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    out = sys.stdout if args.out == "-" else open(args.out, "w")
    for combo in selected:
        rng = random.Random(f"{args.seed}:{combo.name}")
        for _ in range((args.count + combo.slots - 1) // combo.slots):
            out.write(combo.word(rng) + "\n")
    out.close()


if __name__ == "__main__":
    main()
