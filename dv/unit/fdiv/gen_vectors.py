#!/usr/bin/env python3
"""Writes ev_fdiv word vectors: SoftFloat results for divide and square root,
Python integers for the integer divides and an estimate model for vfrec7 and
vfrsqrt7 built from the rule of the RVV specification.

Line format: op sew rm vs1 vs2 active result fflags combo
(op and sew as encoded in ev_pkg, words in hex, fflags ORed over active slots).
"""
import argparse
import random
import sys
from fractions import Fraction

import softfloatpy as sf

OP_CODE = {"div": 0, "rdiv": 1, "sqrt": 2, "rec7": 3, "rsqrt7": 4,
           "divu": 5, "divs": 6, "remu": 7, "rems": 8}
FP_OPS = ["div", "rdiv", "sqrt", "rec7", "rsqrt7"]
INT_OPS = ["divu", "divs", "remu", "rems"]
SEW_CODE = {8: 0, 16: 1, 32: 2, 64: 3}
FP_WIDTHS = [16, 32, 64]
INT_WIDTHS = [8, 16, 32, 64]
ACCURACY_OPS = ["div", "rdiv", "sqrt"]
SF_TYPE = {16: sf.Float16, 32: sf.Float32, 64: sf.Float64}
FLAG_NX, FLAG_UF, FLAG_OF, FLAG_DZ, FLAG_NV = 1, 2, 4, 8, 16


def combos():
    for op in FP_OPS:
        for width in FP_WIDTHS:
            yield op, width
    for op in INT_OPS:
        for width in INT_WIDTHS:
            yield op, width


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
        """sign * sig * 2^exp when it is exactly representable, else None."""
        if sig == 0:
            return self.pack(sign, 0, 0)
        while sig % 2 == 0:
            sig //= 2
            exp += 1
        lead = exp + sig.bit_length() - 1
        if lead > self.emax or sig.bit_length() > self.prec:
            return None
        lsb = max(lead, self.emin) - self.prec + 1
        if exp < lsb:
            return None
        sig <<= exp - lsb
        if lead >= self.emin:
            return self.pack(sign, lead + self.bias, sig)
        return self.pack(sign, 0, sig)

    def value(self, rng, lead, sign=None):
        """Random finite value with its leading bit at 2^lead, clamped to the format."""
        sign = rng.getrandbits(1) if sign is None else sign
        lead = max(min(lead, self.emax), self.emin - self.prec + 1)
        if lead >= self.emin:
            return self.pack(sign, lead + self.bias, rng.getrandbits(self.prec - 1))
        bits = lead - (self.emin - self.prec + 1)
        return self.pack(sign, 0, (1 << bits) | rng.getrandbits(bits) if bits else 1)

    def split(self, bits):
        """(sign, significand, exponent of its last bit, biased exponent, fraction)."""
        sign = bits >> (self.width - 1)
        biased = (bits >> (self.prec - 1)) & self.exp_max
        frac = bits & self.frac_mask
        if biased == 0:
            return sign, frac, self.emin - self.prec + 1, biased, frac
        return sign, frac | (1 << (self.prec - 1)), biased - self.bias - self.prec + 1, biased, frac

    def lead(self, bits):
        _, sig, exp, _, _ = self.split(bits)
        return exp + sig.bit_length() - 1 if sig else self.emin - self.prec

    def specials(self):
        top = self.exp_max
        return [0, self.sign_bit, self.pack(0, top, 0), self.pack(1, top, 0), self.qnan,
                self.qnan | self.sign_bit, self.pack(0, top, 1), self.pack(1, top, self.frac_mask),
                self.pack(0, 0, 1), self.pack(1, 0, 1), self.pack(0, 0, self.frac_mask),
                self.pack(0, 1, 0), self.pack(1, top - 1, self.frac_mask),
                self.pack(0, self.bias, 0), self.pack(1, self.bias, 0),
                self.pack(0, self.bias - 1, self.frac_mask), self.pack(0, self.bias + 1, 0)]


def to_sf(fmt, bits):
    return SF_TYPE[fmt.width].from_bytes(bits.to_bytes(fmt.width // 8, "big"))


def from_sf(value):
    return int.from_bytes(value.to_bytes(), "big")


def softfloat(fmt, op, x, y, rm):
    sf.set_rounding_mode(sf.RoundingMode(rm))
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    sf.set_exception_flags(0)
    prefix = f"f{fmt.width}"
    if op == "sqrt":
        result = getattr(sf, prefix + "_sqrt")(to_sf(fmt, x))
    else:
        result = getattr(sf, prefix + "_div")(to_sf(fmt, x), to_sf(fmt, y))
    return from_sf(result), int(sf.get_exception_flags()) & 0x1F


# Estimates. Each table entry is the 7-bit fraction of the reciprocal (square
# root) at the midpoint of its input interval, rounded to nearest and kept below 2.
def _nearest(value):
    whole = value.numerator // value.denominator
    return whole + (1 if value - whole >= Fraction(1, 2) else 0)


def _rec_entry(index):
    mid = 1 + Fraction(2 * index + 1, 256)
    return min(127, _nearest((2 / mid - 1) * 128))


def _rsqrt_entry(index):
    mid = (1 + Fraction(2 * (index & 63) + 1, 128)) * (1 if index >> 6 else 2)
    # 1/sqrt(mid) lies in (1/2, 1]; the fraction of its double, in 1/128, to nearest
    target = 4 / mid
    low, high = 0, 1 << 20
    while high - low > 1:
        mid_point = (low + high) // 2
        if Fraction(mid_point * mid_point, 1 << 38) <= target:
            low = mid_point
        else:
            high = mid_point
    # low / 2^19 = 2 / sqrt(mid) rounded down far below the table's step
    return min(127, _nearest(Fraction(low, 1 << 19) * 128 - 128))


REC_MODEL = [_rec_entry(i) for i in range(128)]
RSQRT_MODEL = [_rsqrt_entry(i) for i in range(128)]

# FP32 examples of the RVV 1.0 specification, sections "Vector Floating-Point
# Reciprocal Square-Root Estimate Instruction" and "... Reciprocal Estimate ..."
SPEC_EXAMPLES = [
    ("rsqrt7", 0x00718ABC, 0x5F080000), ("rsqrt7", 0x7F765432, 0x1F820000),
    ("rec7", 0x00718ABC, 0x7E900000), ("rec7", 0x7F765432, 0x00214000),
]


def overflow_value(fmt, sign, rm):
    to_inf = rm in (0, 4) or (rm == 2 and sign) or (rm == 3 and not sign)
    if to_inf:
        return fmt.pack(sign, fmt.exp_max, 0)
    return fmt.pack(sign, fmt.exp_max - 1, fmt.frac_mask)


def estimate(fmt, op, x, rm):
    sign, _, _, biased, frac = fmt.split(x)
    p = fmt.prec
    if biased == fmt.exp_max:
        if frac:
            snan = not (frac >> (p - 2)) & 1
            return fmt.qnan, FLAG_NV if snan else 0
        if op == "rsqrt7" and sign:
            return fmt.qnan, FLAG_NV
        return fmt.pack(sign, 0, 0), 0
    if biased == 0 and frac == 0:
        return fmt.pack(sign, fmt.exp_max, 0), FLAG_DZ
    if op == "rsqrt7" and sign:
        return fmt.qnan, FLAG_NV
    # normalized exponent and significand
    exp, sig = biased, frac
    if biased == 0:
        zeros = (p - 1) - frac.bit_length()
        exp = -zeros
        sig = (frac << (1 - exp)) & fmt.frac_mask
    if op == "rsqrt7":
        index = ((exp & 1) << 6) | (sig >> (p - 7))
        out_exp = (3 * fmt.bias - 1 - exp) // 2
        return fmt.pack(sign, out_exp, RSQRT_MODEL[index] << (p - 8)), 0
    out_exp = 2 * fmt.bias - 1 - exp
    if out_exp > 2 * fmt.bias:
        return overflow_value(fmt, sign, rm), FLAG_OF | FLAG_NX
    out_sig = REC_MODEL[sig >> (p - 8)] << (p - 8)
    if out_exp <= 0:
        full = (1 << (p - 1)) | out_sig
        return fmt.pack(sign, 0, full >> (1 - out_exp)), 0
    return fmt.pack(sign, out_exp, out_sig), 0


def integer(op, width, x, y):
    mask = (1 << width) - 1
    if op in ("divs", "rems"):
        sx = x - (1 << width) if x >> (width - 1) else x
        sy = y - (1 << width) if y >> (width - 1) else y
    else:
        sx, sy = x, y
    if sy == 0:
        return (mask if op in ("divu", "divs") else x), 0
    quot = abs(sx) // abs(sy)
    if (sx < 0) != (sy < 0):
        quot = -quot
    rem = sx - quot * sy
    return (quot if op in ("divu", "divs") else rem) & mask, 0


class Generator:
    """Operands of one format and op, weighted toward the hard cases."""

    def __init__(self, op, width, rng):
        self.op, self.width, self.rng = op, width, rng
        self.fmt = Fmt(width) if op in FP_OPS else None

    def int_pair(self):
        rng, w = self.rng, self.width
        mask = (1 << w) - 1
        most_neg = 1 << (w - 1)

        def pick():
            kind = rng.random()
            if kind < 0.1:
                return rng.choice([0, 1, 2, mask, most_neg, most_neg - 1, most_neg + 1, 3])
            if kind < 0.4:
                bits = rng.randint(1, w)
                value = rng.getrandbits(bits)
                return (-value) & mask if rng.random() < 0.5 else value
            return rng.getrandbits(w)

        x, y = pick(), pick()
        if rng.random() < 0.05:
            y = 0
        if rng.random() < 0.05:
            x, y = most_neg, mask
        if rng.random() < 0.1 and y:
            quot = rng.getrandbits(rng.randint(1, w))
            x = (quot * y) & mask
        return x, y

    def div_pair(self):
        """Dividend and divisor."""
        rng, fmt = self.rng, self.fmt
        p = fmt.prec
        kind = rng.random()
        x, y = rng.getrandbits(fmt.width), rng.getrandbits(fmt.width)
        if kind < 0.08:
            return x, y
        if kind < 0.16:
            if rng.random() < 0.5:
                x = rng.choice(fmt.specials())
            if rng.random() < 0.7:
                y = rng.choice(fmt.specials())
            return x, y
        if kind < 0.36:
            # subnormal and tiny results, subnormal operands
            target = fmt.emin + rng.randint(-p - 2, 2)
            ly = rng.randint(fmt.emin - p + 1, fmt.emax)
            if rng.random() < 0.3:
                ly = rng.randint(fmt.emin - p + 1, fmt.emin)
            y = fmt.value(rng, ly)
            x = fmt.value(rng, target + fmt.lead(y))
            return x, y
        if kind < 0.50:
            # overflow
            target = fmt.emax + rng.randint(-1, 1)
            ly = rng.randint(fmt.emin - p + 1, 0)
            y = fmt.value(rng, ly)
            return fmt.value(rng, target + fmt.lead(y)), y
        if kind < 0.70:
            return self.exact_div()
        if kind < 0.85:
            return self.tie_div()
        # close significands, quotient near one
        y = fmt.value(rng, rng.randint(fmt.emin, fmt.emax))
        _, sig, exp, _, _ = fmt.split(y)
        sig = max(1, sig + rng.randint(-3, 3))
        x = fmt.make(rng.getrandbits(1), exp + rng.randint(-5, 5), sig)
        return (x if x is not None else y), y

    def exact_div(self):
        """Quotient with few significant bits, divisor of any shape."""
        rng, fmt = self.rng, self.fmt
        p = fmt.prec
        for _ in range(16):
            qbits = rng.randint(1, p // 2)
            dbits = rng.randint(1, p - qbits)
            quot = rng.getrandbits(qbits) | 1
            div = rng.getrandbits(dbits) | 1
            ey = rng.randint(fmt.emin - p, fmt.emax - p)
            eq = rng.randint(fmt.emin - p - 2, fmt.emax - qbits)
            y = fmt.make(rng.getrandbits(1), ey, div)
            x = fmt.make(rng.getrandbits(1), ey + eq, div * quot)
            if x is not None and y is not None:
                return x, y
        return fmt.pack(0, fmt.bias, 0), fmt.pack(0, fmt.bias, 0)

    def tie_div(self):
        """Subnormal quotients exactly on or next to a rounding midpoint."""
        rng, fmt = self.rng, self.fmt
        p = fmt.prec
        for _ in range(16):
            mult = rng.choice([1, 1, 3, 5, 7])
            qbits = rng.randint(1, p - mult.bit_length())
            quot = rng.getrandbits(qbits) | 1
            # quot * 2^(emin - p) sits on a midpoint of the subnormal grid
            eq = fmt.emin - p - rng.randint(0, 2)
            ey = rng.randint(fmt.emin - p + 1, fmt.emax - mult.bit_length())
            y = fmt.make(0, ey, mult)
            x = fmt.make(rng.getrandbits(1), ey + eq, quot * mult + rng.choice([0, 0, 0, 1, -1]))
            if x is not None and y is not None:
                return x, y ^ (fmt.sign_bit * rng.getrandbits(1))
        return fmt.pack(0, 1, 1), fmt.pack(0, fmt.bias + 1, 0)

    def sqrt_operand(self):
        rng, fmt = self.rng, self.fmt
        p = fmt.prec
        kind = rng.random()
        if kind < 0.1:
            return rng.getrandbits(fmt.width)
        if kind < 0.2:
            return rng.choice(fmt.specials())
        if kind < 0.45:
            return fmt.value(rng, rng.randint(fmt.emin - p + 1, fmt.emin), 0)
        if kind < 0.7:
            # exact roots and their neighbours
            root_bits = rng.randint(1, (p + 1) // 2)
            root = rng.getrandbits(root_bits) | 1
            exp = rng.randint((fmt.emin - p) // 2, fmt.emax // 2 - root_bits)
            x = fmt.make(0, 2 * exp, root * root)
            if x is None:
                return fmt.pack(0, fmt.bias, 0)
            return max(0, x + rng.choice([0, 0, 0, 1, -1]))
        if kind < 0.8:
            return fmt.make(0, 2 * rng.randint(fmt.emin // 2 - p, fmt.emax // 2), 1) or 0
        return fmt.value(rng, rng.randint(fmt.emin - p + 1, fmt.emax), 0)

    def est_operand(self):
        rng, fmt = self.rng, self.fmt
        p = fmt.prec
        kind = rng.random()
        if kind < 0.15:
            return rng.choice(fmt.specials())
        if kind < 0.45:
            return fmt.value(rng, rng.randint(fmt.emin - p + 1, fmt.emin))
        if kind < 0.6:
            return fmt.value(rng, rng.randint(fmt.emax - 2, fmt.emax))
        return rng.getrandbits(fmt.width)

    def pair(self):
        if self.fmt is None:
            return self.int_pair()
        if self.op in ("div", "rdiv"):
            return self.div_pair()
        if self.op == "sqrt":
            return self.sqrt_operand(), self.rng.getrandbits(self.width)
        return self.est_operand(), self.rng.getrandbits(self.width)

    def expected(self, x, y, rm):
        if self.fmt is None:
            return integer(self.op, self.width, x, y)
        if self.op in ("rec7", "rsqrt7"):
            return estimate(self.fmt, self.op, x, rm)
        return softfloat(self.fmt, self.op, x, y, rm)


def words(op, width, gen, rng, pairs, rm, active):
    """One vector line from the slot operand pairs; x is the dividend."""
    vs1 = vs2 = result = 0
    flags = 0
    for slot, (x, y) in enumerate(pairs):
        value, fl = gen.expected(x, y, rm)
        if op == "rdiv":
            vs1 |= x << (slot * width)
            vs2 |= y << (slot * width)
        else:
            vs2 |= x << (slot * width)
            vs1 |= y << (slot * width)
        result |= value << (slot * width)
        if active >> slot & 1:
            flags |= fl
    return (f"{OP_CODE[op]} {SEW_CODE[width]} {rm} {vs1:016x} {vs2:016x} {active:02x} "
            f"{result:016x} {flags:02x} {op}_{width}")


def random_lines(op, width, count, seed, all_active=False):
    rng = random.Random(f"{seed}:{op}:{width}")
    gen = Generator(op, width, rng)
    slots = 64 // width
    for _ in range((count + slots - 1) // slots):
        rm = rng.randrange(5)
        pairs = [gen.pair() for _ in range(slots)]
        if op == "rdiv":
            # the scalar sits in every slot of vs1
            pairs = [(pairs[0][0], y) for _, y in pairs]
        active = (1 << slots) - 1
        mask_draw = rng.random()
        if mask_draw < 0.3 and not all_active:
            active = rng.getrandbits(slots)
        yield words(op, width, gen, rng, pairs, rm, active)


def integer_pairs_lines(op, seed):
    """Every pair of 8-bit operands of one integer divide, eight to a word."""
    rng = random.Random(f"{seed}:{op}:8:all")
    gen = Generator(op, 8, rng)
    pairs = [(x, y) for x in range(256) for y in range(256)]
    for start in range(0, len(pairs), 8):
        yield words(op, 8, gen, rng, pairs[start:start + 8], 0, 0xFF)


def check_estimates(path):
    """Compares the estimate model with every line of an estimate vector file."""
    code_op = {code: op for op, code in OP_CODE.items()}
    code_sew = {code: sew for sew, code in SEW_CODE.items()}
    lines = mismatches = 0
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            if not text.strip() or text.startswith("#"):
                continue
            fields = text.split()
            if len(fields) != 9:
                sys.exit(f"{path}:{number}: unparsed line")
            op, width = code_op[int(fields[0])], code_sew[int(fields[1])]
            if op not in ("rec7", "rsqrt7"):
                sys.exit(f"{path}:{number}: {op} is not an estimate")
            fmt, rm = Fmt(width), int(fields[2])
            vs2, active, result, flags = (int(f, 16) for f in fields[4:8])
            mask = (1 << width) - 1
            seen_result = seen_flags = 0
            for slot in range(64 // width):
                if active >> slot & 1:
                    value, fl = estimate(fmt, op, vs2 >> (slot * width) & mask, rm)
                    seen_result |= value << (slot * width)
                    seen_flags |= fl
                else:
                    seen_result |= result & (mask << (slot * width))
            lines += 1
            if (seen_result, seen_flags) != (result, flags):
                mismatches += 1
                if mismatches <= 10:
                    print(f"{path}:{number}: {op}_{width} rm {rm} vs2 {vs2:016x}: expected "
                          f"{result:016x} flags {flags:02x}, model {seen_result:016x} "
                          f"flags {seen_flags:02x}")
    print(f"estimate model: {lines} lines, {mismatches} mismatches against {path}")
    if lines == 0 or mismatches:
        sys.exit(1)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--count", type=int, default=2000, help="elements per format and op")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--only", help="one op:width, for example sqrt:32")
    parser.add_argument("--ops", help="comma-separated ops, every width")
    parser.add_argument("--exhaustive-int", action="store_true",
                        help="every pair of 8-bit operands of the integer divides")
    parser.add_argument("--all-active", action="store_true",
                        help="every slot active, so every element is checked")
    parser.add_argument("--check-estimates", metavar="FILE",
                        help="compare the estimate model with an estimate vector file")
    parser.add_argument("--out", default="-")
    args = parser.parse_args()
    for op, operand, result in SPEC_EXAMPLES:
        if estimate(Fmt(32), op, operand, 0)[0] != result:
            sys.exit(f"estimate model disagrees with the specification's {op} example")
    if args.check_estimates:
        check_estimates(args.check_estimates)
        return
    out = sys.stdout if args.out == "-" else open(args.out, "w")
    if args.exhaustive_int:
        for op in INT_OPS:
            for line in integer_pairs_lines(op, args.seed):
                out.write(line + "\n")
    else:
        selected = list(combos())
        if args.only:
            op, width = args.only.split(":")
            selected = [(op, int(width))]
        elif args.ops:
            wanted = args.ops.split(",")
            selected = [c for c in selected if c[0] in wanted]
        for op, width in selected:
            for line in random_lines(op, width, args.count, args.seed, args.all_active):
                out.write(line + "\n")
    if out is not sys.stdout:
        out.close()


if __name__ == "__main__":
    main()
