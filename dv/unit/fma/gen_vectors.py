#!/usr/bin/env python3
"""Writes ev_fma word vectors with SoftFloat results for the unit testbench."""
import argparse
import random
import sys

import softfloatpy as sf

# format name: (width, exponent bits, port code)
FORMATS = {"fp16": (16, 5, 0), "fp32": (32, 8, 1), "fp64": (64, 11, 2)}
NARROW = {"fp32": "fp16", "fp64": "fp32"}
SF_TYPE = {"fp16": sf.Float16, "fp32": sf.Float32, "fp64": sf.Float64}
SF_PREFIX = {"fp16": "f16", "fp32": "f32", "fp64": "f64"}

# op name: (b_one, mul_only, neg_prod, neg_addend, a/b/c narrow or None when the op is not widening)
OPS = {
    "fma_pp": (0, 0, 0, 0, None),
    "fma_pn": (0, 0, 0, 1, None),
    "fma_np": (0, 0, 1, 0, None),
    "fma_nn": (0, 0, 1, 1, None),
    "add": (1, 0, 0, 0, None),
    "sub": (1, 0, 0, 1, None),
    "mul": (0, 1, 0, 0, None),
    "wfma_pp": (0, 0, 0, 0, (1, 1, 0)),
    "wfma_pn": (0, 0, 0, 1, (1, 1, 0)),
    "wfma_np": (0, 0, 1, 0, (1, 1, 0)),
    "wfma_nn": (0, 0, 1, 1, (1, 1, 0)),
    "wadd": (1, 0, 0, 0, (1, 0, 1)),
    "wsub": (1, 0, 0, 1, (1, 0, 1)),
    "wadd_w": (1, 0, 0, 0, (0, 0, 1)),
    "wsub_w": (1, 0, 0, 1, (0, 0, 1)),
    "wmul": (0, 1, 0, 0, (1, 1, 0)),
}
PLAIN_FORMATS = ["fp16", "fp32", "fp64"]
WIDE_FORMATS = ["fp32", "fp64"]
FLAGS_MASK = 0x1F


def combos():
    for name, spec in OPS.items():
        for fmt in WIDE_FORMATS if spec[4] else PLAIN_FORMATS:
            yield fmt, name


class Format:
    def __init__(self, name):
        self.name = name
        self.width, self.exp_bits, self.code = FORMATS[name]
        self.prec = self.width - self.exp_bits
        self.bias = (1 << (self.exp_bits - 1)) - 1
        self.emin = 1 - self.bias
        self.emax = self.bias
        self.sign_bit = 1 << (self.width - 1)
        self.frac_mask = (1 << (self.prec - 1)) - 1
        self.exp_max = (1 << self.exp_bits) - 1

    def pack(self, sign, biased, frac):
        return (sign << (self.width - 1)) | (biased << (self.prec - 1)) | (frac & self.frac_mask)

    def make(self, sign, exp, sig):
        """Encodes sign * sig * 2^exp when it is exact, else None."""
        if sig == 0:
            return self.pack(sign, 0, 0)
        lead = exp + sig.bit_length() - 1
        if lead > self.emax:
            return None
        lsb = max(lead, self.emin) - self.prec + 1
        if exp < lsb:
            if sig & ((1 << (lsb - exp)) - 1):
                return None
            sig >>= lsb - exp
        else:
            sig <<= exp - lsb
        if lead >= self.emin:
            return self.pack(sign, lead + self.bias, sig)
        return self.pack(sign, 0, sig)

    def random_exp(self, rng, low, high):
        low = max(low, self.emin - self.prec + 1)
        high = min(high, self.emax)
        return rng.randint(low, high) if low <= high else self.emin

    def value(self, rng, lead_exp, sign=None):
        """Random finite value with its leading bit at 2^lead_exp (clamped to the format)."""
        sign = rng.getrandbits(1) if sign is None else sign
        lead_exp = max(min(lead_exp, self.emax), self.emin - self.prec + 1)
        if lead_exp >= self.emin:
            return self.pack(sign, lead_exp + self.bias, rng.getrandbits(self.prec - 1))
        bits = lead_exp - (self.emin - self.prec + 1)
        return self.pack(sign, 0, (1 << bits) | rng.getrandbits(bits) if bits else 1)

    def lead(self, bits):
        biased = (bits >> (self.prec - 1)) & self.exp_max
        frac = bits & self.frac_mask
        if biased:
            return biased - self.bias
        return self.emin - self.prec + frac.bit_length()

    def specials(self):
        top = self.exp_max
        return [
            0, self.sign_bit, self.pack(0, top, 0), self.pack(1, top, 0),
            self.pack(0, top, 1 << (self.prec - 2)), self.pack(1, top, 1 << (self.prec - 2)),
            self.pack(0, top, 1), self.pack(1, top, self.frac_mask),
            self.pack(0, 0, 1), self.pack(1, 0, 1), self.pack(0, 0, self.frac_mask),
            self.pack(0, 1, 0), self.pack(1, 1, 0), self.pack(0, top - 1, self.frac_mask),
            self.pack(1, top - 1, self.frac_mask), self.pack(0, self.bias, 0),
            self.pack(1, self.bias, 0), self.pack(0, self.bias - 1, self.frac_mask),
        ]


def to_sf(fmt, bits):
    return SF_TYPE[fmt.name].from_bytes(bits.to_bytes(fmt.width // 8, "big"))


def from_sf(value):
    return int.from_bytes(value.to_bytes(), "big")


def sf_call(name, *args):
    return getattr(sf, name)(*args)


class Generator:
    """Operand triples for one format and op, weighted toward hard cases."""

    def __init__(self, fmt_name, op, rng):
        self.wide = Format(fmt_name)
        self.b_one, self.mul_only, self.neg_prod, self.neg_addend, narrow = OPS[op]
        self.narrow = narrow or (0, 0, 0)
        self.nfmt = Format(NARROW[fmt_name]) if narrow else self.wide
        self.rng = rng

    def fmt_of(self, index):
        return self.nfmt if self.narrow[index] else self.wide

    def random_operand(self, index):
        return self.rng.getrandbits(self.fmt_of(index).width)

    def triple(self):
        rng = self.rng
        kind = rng.random()
        fa, fb, fc = self.fmt_of(0), self.fmt_of(1), self.fmt_of(2)
        a, b, c = (self.random_operand(i) for i in range(3))
        if kind < 0.08:
            return a, b, c
        if kind < 0.18:
            ops = [a, b, c]
            for i, f in enumerate((fa, fb, fc)):
                if rng.random() < 0.6:
                    ops[i] = rng.choice(f.specials())
            return tuple(ops)

        if kind < 0.45:
            # cancellation: c near -(a*b)
            ea = fa.random_exp(rng, fa.emin - fa.prec, fa.emax)
            if self.b_one:
                ea = fa.random_exp(rng, fc.emin - fc.prec, fc.emax)
            eb = fb.random_exp(rng, self.wide.emin - ea, self.wide.emax - ea)
            a, b = fa.value(rng, ea), fb.value(rng, eb)
            return a, b, self.cancel(a, b)
        if kind < 0.62:
            # subnormal results: product and addend near the bottom of the range
            target = self.wide.emin + rng.randint(-self.wide.prec - 2, 3)
            ea = fa.random_exp(rng, target - fb.emax, target - fb.emin + fb.prec)
            a = fa.value(rng, ea)
            b = fb.value(rng, target - fa.lead(a))
            c = fc.value(rng, target + rng.randint(-self.wide.prec, 2))
            if rng.random() < 0.5:
                c = self.cancel(a, b) if rng.random() < 0.5 else fc.value(rng, fc.emin - rng.randint(1, fc.prec))
            return a, b, c
        if kind < 0.77:
            # overflow: product or sum near the top of the range
            target = self.wide.emax + rng.randint(-2, 1)
            a = fa.value(rng, fa.random_exp(rng, target - fb.emax, min(fa.emax, target - fb.emin)))
            b = fb.value(rng, target - fa.lead(a))
            c = fc.value(rng, min(fc.emax, target + rng.randint(-3, 0)))
            return a, b, c
        return self.tie()

    def cancel(self, a, b):
        """Addend that cancels the exact product a*b in its leading bits."""
        rng = self.rng
        sa, ma, xa = self.split(self.fmt_of(0), a)
        if self.b_one:
            sb, mb, xb = 0, 1, 0
        else:
            sb, mb, xb = self.split(self.fmt_of(1), b)
        sign = sa ^ sb ^ self.neg_prod ^ self.neg_addend ^ 1
        sig, exp = ma * mb, xa + xb
        fc = self.fmt_of(2)
        shift = max(0, sig.bit_length() - fc.prec)
        sig >>= shift
        exp += shift
        sig += rng.randint(-3, 3)
        if sig <= 0:
            sig = 1
        bits = fc.make(sign, exp, sig)
        return bits if bits is not None else fc.value(rng, exp + sig.bit_length() - 1, sign)

    def tie(self):
        """Exact result halfway between two neighbours, or close to it."""
        wide, rng = self.wide, self.rng
        fa, fb, fc = self.fmt_of(0), self.fmt_of(1), self.fmt_of(2)
        p = wide.prec
        lead = rng.randint(wide.emin - p, wide.emax - 1)
        if self.b_one:
            # a + c with the last bit of c on the round position of a
            odd = rng.randrange(1, 1 << min(fc.prec - 1, 8), 2)
            exp = fc.random_exp(rng, fc.emin - fc.prec + 1, fc.emax - 8)
            c = fc.make(rng.getrandbits(1), exp, odd)
            a = fa.value(rng, exp + p - 1 + rng.randint(1, 3))
            return a, self.random_operand(1), c
        if rng.random() < 0.5:
            # an odd product on the round position of a larger addend
            ma = rng.randrange(1, 1 << rng.randint(1, fa.prec), 2)
            mb = rng.randrange(1, 1 << rng.randint(1, fb.prec), 2)
            ea = fa.random_exp(rng, fa.emin - fa.prec + 1, fa.emax - fa.prec)
            eb = fb.random_exp(rng, fb.emin - fb.prec + 1, fb.emax - fb.prec)
            a = fa.make(rng.getrandbits(1), ea, ma)
            b = fb.make(rng.getrandbits(1), eb, mb)
            exp = ea + eb + 1
            if (ma * mb).bit_length() + 2 < p:
                exp -= rng.randint(0, 1)
            c = fc.make(rng.getrandbits(1), exp, rng.randrange(1 << (fc.prec - 1), 1 << fc.prec))
            if a is not None and b is not None and c is not None:
                return a, b, c
        # a*b with p + 1 significant bits, the last one set
        bits_a = rng.randint(2, fa.prec)
        bits_b = min(fb.prec, p + 1 - bits_a + 1)
        for _ in range(8):
            ma = rng.randrange(1 << (bits_a - 1), 1 << bits_a) | 1
            mb = rng.randrange(1 << (bits_b - 1), 1 << bits_b) | 1
            if (ma * mb).bit_length() >= p + 1:
                break
        ea = rng.randint(wide.emin - p, wide.emax - bits_a) // 2
        eb = lead - ea - (ma * mb).bit_length() + 1
        a = fa.make(rng.getrandbits(1), ea, ma)
        b = fb.make(rng.getrandbits(1), eb, mb)
        if a is None or b is None:
            return self.random_operand(0), self.random_operand(1), self.random_operand(2)
        drop = (ma * mb).bit_length() - p
        ulp_exp = ea + eb + drop
        c = fc.make(rng.getrandbits(1), ulp_exp, rng.randrange(0, 1 << min(fc.prec, 8)))
        if c is None or rng.random() < 0.3:
            c = fc.sign_bit * rng.getrandbits(1)
        return a, b, c

    @staticmethod
    def split(fmt, bits):
        sign = bits >> (fmt.width - 1)
        biased = (bits >> (fmt.prec - 1)) & fmt.exp_max
        frac = bits & fmt.frac_mask
        if biased == 0:
            return sign, frac, fmt.emin - fmt.prec + 1
        if biased == fmt.exp_max:
            return sign, 1 << (fmt.prec - 1), fmt.emax - fmt.prec + 1
        return sign, frac | (1 << (fmt.prec - 1)), biased - fmt.bias - fmt.prec + 1

    def expected(self, a, b, c, rm):
        """SoftFloat result and flags of one slot."""
        wide = self.wide
        w, n = SF_PREFIX[wide.name], SF_PREFIX[self.nfmt.name]
        sf.set_rounding_mode(sf.RoundingMode(rm))
        sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
        sf.set_exception_flags(0)
        ops = []
        for index, bits in enumerate((a, b, c)):
            if self.narrow[index]:
                ops.append(sf_call(f"{n}_to_{w}", to_sf(self.nfmt, bits)))
            else:
                ops.append(to_sf(wide, bits))
        x, y, z = ops
        if self.neg_prod:
            x = sf_call(f"{w}_neg", x)
        if self.b_one:
            fn = f"{w}_sub" if self.neg_addend else f"{w}_add"
            result = sf_call(fn, x, z)
        elif self.mul_only:
            result = sf_call(f"{w}_mul", x, y)
        else:
            if self.neg_addend:
                z = sf_call(f"{w}_neg", z)
            result = sf_call(f"{w}_mul_add", x, y, z)
        return from_sf(result), int(sf.get_exception_flags()) & FLAGS_MASK


def word_lines(fmt_name, op, count, seed):
    """Yields vector lines, one ev_fma word each, covering count slots."""
    rng = random.Random(f"{seed}:{fmt_name}:{op}")
    gen = Generator(fmt_name, op, rng)
    wide = gen.wide
    slots = 64 // wide.width
    b_one, mul_only, neg_prod, neg_addend, _ = OPS[op]
    narrow = gen.narrow
    for _ in range((count + slots - 1) // slots):
        rm = rng.randrange(5)
        words = [0, 0, 0]
        result = 0
        flags = []
        garbage = rng.random() < 0.5
        for slot in range(slots):
            a, b, c = gen.triple()
            value, fl = gen.expected(a, b, c, rm)
            for index, bits in enumerate((a, b, c)):
                if narrow[index] and garbage:
                    bits |= rng.getrandbits(wide.width // 2) << (wide.width // 2)
                words[index] |= bits << (slot * wide.width)
            result |= value << (slot * wide.width)
            flags.append(fl)
        flags += [0] * (4 - slots)
        yield (f"{fmt_name} {op} {wide.code} {rm} {narrow[0]} {narrow[1]} {narrow[2]} "
               f"{b_one} {mul_only} {neg_prod} {neg_addend} "
               f"{words[0]:016x} {words[1]:016x} {words[2]:016x} {result:016x} "
               + " ".join(f"{f:02x}" for f in flags))


def directed_triples(gen):
    """Sign-of-zero, invalid, exact-cancellation and tininess cases of one format and op."""
    fa, fb, fc = gen.fmt_of(0), gen.fmt_of(1), gen.fmt_of(2)
    triples = []
    zeros = [(0, 0), (1, 0)]
    for sa, _ in zeros:
        for sb, _ in zeros:
            for sc, _ in zeros:
                triples.append((fa.pack(sa, 0, 0), fb.pack(sb, 0, 0), fc.pack(sc, 0, 0)))
    one_b = fb.pack(0, fb.bias, 0)
    inf_a, qnan_c, snan_c = fa.pack(0, fa.exp_max, 0), fc.pack(0, fc.exp_max, 1 << (fc.prec - 2)), fc.pack(0, fc.exp_max, 1)
    invalid = []
    for c in (qnan_c, snan_c, fc.pack(0, fc.bias, 0), fc.pack(1, fc.exp_max, 0)):
        invalid.append((inf_a, fb.pack(0, 0, 0), c))
        invalid.append((inf_a, one_b, c))
    # a*b exactly cancelled by c: zero whose sign depends on the rounding mode
    for sig_a, sig_b in ((3, 5), (fa.frac_mask, 7), (1, 1)):
        a = fa.make(0, 0, sig_a)
        b = one_b if gen.b_one else fb.make(1, -2, sig_b)
        if a is None or b is None:
            continue
        _, ma, xa = gen.split(fa, a)
        sb_, mb, xb = gen.split(fb, b) if not gen.b_one else (0, 1, 0)
        c = fc.make(sb_ ^ gen.neg_prod ^ gen.neg_addend ^ 1, xa + xb, ma * mb)
        if c is not None:
            triples.append((a, b, c))
    # products just below the smallest normal number
    min_normal = gen.wide.pack(0, 1, 0)
    for b in (fb.pack(0, fb.bias - 1, fb.frac_mask), fb.pack(0, fb.bias - 1, fb.frac_mask - 1),
              fb.pack(0, fb.bias, 1)):
        for c in (0, fc.pack(0, 0, 1), fc.pack(1, 0, 1)):
            a = min_normal if not gen.narrow[0] else fa.pack(0, 1, 0)
            triples.append((a, b, c))
    return triples, invalid


def directed_lines(seed):
    """Yields directed vector lines for every format and op under every rounding mode."""
    for fmt_name, op in combos():
        rng = random.Random(f"{seed}:{fmt_name}:{op}:directed")
        gen = Generator(fmt_name, op, rng)
        wide = gen.wide
        slots = 64 // wide.width
        b_one, mul_only, neg_prod, neg_addend, _ = OPS[op]
        every_mode, invalid = directed_triples(gen)
        for rm in range(5):
            triples = every_mode + (invalid if rm == 0 else [])
            triples += [triples[-1]] * (-len(triples) % slots)
            for start in range(0, len(triples), slots):
                words = [0, 0, 0]
                result = 0
                flags = []
                for slot, triple in enumerate(triples[start:start + slots]):
                    value, fl = gen.expected(*triple, rm)
                    for index, bits in enumerate(triple):
                        words[index] |= bits << (slot * wide.width)
                    result |= value << (slot * wide.width)
                    flags.append(fl)
                flags += [0] * (4 - slots)
                yield (f"{fmt_name} {op} {wide.code} {rm} {gen.narrow[0]} {gen.narrow[1]} "
                       f"{gen.narrow[2]} {b_one} {mul_only} {neg_prod} {neg_addend} "
                       f"{words[0]:016x} {words[1]:016x} {words[2]:016x} {result:016x} "
                       + " ".join(f"{f:02x}" for f in flags))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--count", type=int, default=3000, help="slots per format and op")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--only", help="one format:op, for example fp32:fma_pn")
    parser.add_argument("--out", default="-")
    parser.add_argument("--directed", action="store_true",
                        help="the directed corner cases kept in dv/tests/cases")
    args = parser.parse_args()
    if args.directed:
        out = sys.stdout if args.out == "-" else open(args.out, "w")
        out.write("# generated by dv/unit/fma/gen_vectors.py --directed; do not edit\n")
        for line in directed_lines(args.seed):
            out.write(line + "\n")
        out.close()
        return
    selected = list(combos())
    if args.only:
        selected = [tuple(args.only.split(":"))]
        if selected[0] not in set(combos()):
            sys.exit(f"unknown format:op {args.only}")
    out = sys.stdout if args.out == "-" else open(args.out, "w")
    for fmt_name, op in selected:
        for line in word_lines(fmt_name, op, args.count, args.seed):
            out.write(line + "\n")
    out.close()


if __name__ == "__main__":
    main()
