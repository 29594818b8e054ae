#!/usr/bin/env python3
"""Write FPU test vectors with expected results from SoftFloat (softfloatpy).

Each line holds, in hex: op dbl rm ifmt a b c result flags.
"""

import argparse
import random

import softfloatpy as sf

# operation codes of fop_e
ADD, SUB, MUL, MADD, MSUB, NMSUB, NMADD = 0, 1, 2, 3, 4, 5, 6
MIN, MAX, EQ, LT, LE = 7, 8, 9, 10, 11
F2F, F2I, I2F, DIV, SQRT = 12, 13, 14, 15, 16
IDIV, IDIVU, IREM, IREMU = 17, 18, 19, 20

IFMT_W, IFMT_WU, IFMT_L, IFMT_LU = 0, 1, 2, 3

M64 = (1 << 64) - 1
M32 = (1 << 32) - 1
BOX = 0xFFFF_FFFF_0000_0000
CNAN_S = 0x7FC0_0000


class Fmt:
    def __init__(self, dbl):
        self.dbl = dbl
        self.ebits = 11 if dbl else 8
        self.fbits = 52 if dbl else 23
        self.bias = (1 << (self.ebits - 1)) - 1
        self.emax = (1 << self.ebits) - 1

    def pack(self, sign, exp, frac):
        return (sign << (self.ebits + self.fbits)) | (exp << self.fbits) | frac


D = Fmt(True)
S = Fmt(False)


def box(fmt, bits, rng):
    """Register image of a value; binary32 is NaN-boxed, now and then improperly."""
    if fmt.dbl:
        return bits
    if rng.random() < 0.02:
        return (rng.getrandbits(32) << 32) | bits
    return BOX | bits


def unbox(fmt, reg):
    if fmt.dbl:
        return reg
    if (reg >> 32) != M32:
        return CNAN_S
    return reg & M32


def rand_frac(fmt, rng):
    kind = rng.random()
    frac = rng.getrandbits(fmt.fbits)
    if kind < 0.35:
        cut = rng.randrange(fmt.fbits + 1)
        frac = (frac >> cut) << cut
    elif kind < 0.45:
        frac = (1 << fmt.fbits) - 1 - (rng.getrandbits(3) if rng.random() < 0.5 else 0)
    elif kind < 0.5:
        frac = rng.getrandbits(3)
    return frac


def rand_float(fmt, rng, exp=None):
    """Random bit pattern: specials, subnormals and normals near an exponent or anywhere."""
    sign = rng.getrandbits(1)
    roll = rng.random()
    if roll < 0.12:
        pick = rng.randrange(11)
        if pick == 0:
            return fmt.pack(sign, 0, 0)
        if pick == 1:
            return fmt.pack(sign, fmt.emax, 0)
        if pick == 2:
            return fmt.pack(rng.getrandbits(1), fmt.emax, (1 << (fmt.fbits - 1)) |
                            rng.getrandbits(fmt.fbits - 1))
        if pick == 3:
            return fmt.pack(rng.getrandbits(1), fmt.emax,
                            max(1, rng.getrandbits(fmt.fbits - 1)))
        if pick == 4:
            return fmt.pack(sign, 0, 1)
        if pick == 5:
            return fmt.pack(sign, 0, (1 << fmt.fbits) - 1)
        if pick == 6:
            return fmt.pack(sign, 1, 0)
        if pick == 7:
            return fmt.pack(sign, fmt.emax - 1, (1 << fmt.fbits) - 1)
        if pick == 8:
            return fmt.pack(sign, fmt.bias, 0)
        if pick == 9:
            return fmt.pack(sign, fmt.emax - 1, rand_frac(fmt, rng))
        return fmt.pack(sign, 1, rand_frac(fmt, rng))
    if roll < 0.2:
        return fmt.pack(sign, 0, rand_frac(fmt, rng) or 1)
    if exp is None:
        e = rng.randrange(1, fmt.emax)
    else:
        e = min(max(exp, 1), fmt.emax - 1)
    return fmt.pack(sign, e, rand_frac(fmt, rng))


def biased_exp(fmt, bits):
    return (bits >> fmt.fbits) & fmt.emax


def near(fmt, bits, rng, spread):
    return biased_exp(fmt, bits) + rng.randrange(-spread, spread + 1)


def sf_float(fmt, bits):
    if fmt.dbl:
        return sf.Float64.from_bytes(bits.to_bytes(8, "big"))
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def sf_bits(value):
    return int.from_bytes(value.to_bytes(), "big")


def result_reg(fmt, value):
    bits = sf_bits(value)
    return bits if fmt.dbl else BOX | bits


def sext32(value):
    value &= M32
    return (value | (M32 << 32)) if value >> 31 else value


def fp_ref(op, fmt, rm, a, b, c):
    """Expected register value and flags of an FP operation on register images."""
    sf.set_rounding_mode(sf.RoundingMode(rm))
    sf.set_exception_flags(0)
    pre = "f64_" if fmt.dbl else "f32_"
    fa, fb, fc = (sf_float(fmt, unbox(fmt, x)) for x in (a, b, c))
    if op == ADD:
        res = result_reg(fmt, getattr(sf, pre + "add")(fa, fb))
    elif op == SUB:
        res = result_reg(fmt, getattr(sf, pre + "sub")(fa, fb))
    elif op == MUL:
        res = result_reg(fmt, getattr(sf, pre + "mul")(fa, fb))
    elif op in (MADD, MSUB, NMSUB, NMADD):
        neg = getattr(sf, pre + "neg")
        x = neg(fa) if op in (NMSUB, NMADD) else fa
        z = neg(fc) if op in (MSUB, NMADD) else fc
        res = result_reg(fmt, getattr(sf, pre + "mul_add")(x, fb, z))
    elif op == DIV:
        res = result_reg(fmt, getattr(sf, pre + "div")(fa, fb))
    elif op == SQRT:
        res = result_reg(fmt, getattr(sf, pre + "sqrt")(fa))
    elif op == EQ:
        res = int(getattr(sf, pre + "eq")(fa, fb))
    elif op == LT:
        res = int(getattr(sf, pre + "lt")(fa, fb))
    elif op == LE:
        res = int(getattr(sf, pre + "le")(fa, fb))
    elif op in (MIN, MAX):
        res = minmax_ref(op, fmt, fa, fb)
    else:
        raise ValueError(op)
    return res, sf.get_exception_flags()


def minmax_ref(op, fmt, fa, fb):
    pre = "f64_" if fmt.dbl else "f32_"
    is_nan = getattr(sf, pre + "is_nan")
    is_snan = getattr(sf, pre + "is_signaling_nan")
    flags = 16 if (is_snan(fa) or is_snan(fb)) else 0
    a_bits, b_bits = sf_bits(fa), sf_bits(fb)
    if is_nan(fa) and is_nan(fb):
        res = 0x7FF8_0000_0000_0000 if fmt.dbl else BOX | CNAN_S
    elif is_nan(fa):
        res = b_bits if fmt.dbl else BOX | b_bits
    elif is_nan(fb):
        res = a_bits if fmt.dbl else BOX | a_bits
    else:
        lt = getattr(sf, pre + "lt_quiet")(fa, fb)
        eq = getattr(sf, pre + "eq")(fa, fb)
        sign_a = a_bits >> (63 if fmt.dbl else 31)
        if eq:
            pick_a = bool(sign_a) if op == MIN else not sign_a
        else:
            pick_a = lt if op == MIN else not lt
        bits = a_bits if pick_a else b_bits
        res = bits if fmt.dbl else BOX | bits
    sf.set_exception_flags(flags)
    return res


def f2f_ref(dbl, rm, a):
    sf.set_rounding_mode(sf.RoundingMode(rm))
    sf.set_exception_flags(0)
    if dbl:
        res = sf_bits(sf.f32_to_f64(sf_float(S, unbox(S, a))))
    else:
        res = BOX | sf_bits(sf.f64_to_f32(sf_float(D, a)))
    return res, sf.get_exception_flags()


def f2i_ref(dbl, rm, ifmt, a):
    fmt = D if dbl else S
    sf.set_rounding_mode(sf.RoundingMode(rm))
    sf.set_exception_flags(0)
    pre = "f64_to_" if dbl else "f32_to_"
    name = ["i32", "ui32", "i64", "ui64"][ifmt]
    value = getattr(sf, pre + name)(sf_float(fmt, unbox(fmt, a)), sf.RoundingMode(rm), True)
    bits = int.from_bytes(value.to_bytes(), "big")
    if ifmt in (IFMT_W, IFMT_WU):
        bits = sext32(bits)
    return bits, sf.get_exception_flags()


def i2f_ref(dbl, rm, ifmt, a):
    sf.set_rounding_mode(sf.RoundingMode(rm))
    sf.set_exception_flags(0)
    post = "_to_f64" if dbl else "_to_f32"
    if ifmt == IFMT_W:
        src = sf.Int32.from_bytes((a & M32).to_bytes(4, "big"))
    elif ifmt == IFMT_WU:
        src = sf.UInt32.from_bytes((a & M32).to_bytes(4, "big"))
    elif ifmt == IFMT_L:
        src = sf.Int64.from_bytes(a.to_bytes(8, "big"))
    else:
        src = sf.UInt64.from_bytes(a.to_bytes(8, "big"))
    name = ["i32", "ui32", "i64", "ui64"][ifmt] + post
    res = getattr(sf, name)(src)
    return result_reg(D if dbl else S, res), sf.get_exception_flags()


def idiv_ref(op, ifmt, a, b):
    """RISC-V integer divide and remainder, written from the ISA manual."""
    word = ifmt in (IFMT_W, IFMT_WU)
    bits = 32 if word else 64
    mask = (1 << bits) - 1
    x, y = a & mask, b & mask
    signed = op in (IDIV, IREM)
    if signed:
        x = x - (1 << bits) if x >> (bits - 1) else x
        y = y - (1 << bits) if y >> (bits - 1) else y
    if y == 0:
        q, r = -1, x
    elif signed and x == -(1 << (bits - 1)) and y == -1:
        q, r = x, 0
    else:
        q = abs(x) // abs(y)
        if (x < 0) != (y < 0):
            q = -q
        r = x - q * y
    res = (q if op in (IDIV, IDIVU) else r) & mask
    if word:
        res = sext32(res)
    return res & M64


def rand_int(rng, bits):
    roll = rng.random()
    top = 1 << bits
    if roll < 0.15:
        return rng.choice([0, 1, 2, top - 1, top - 2, top >> 1, (top >> 1) - 1,
                           (top >> 1) + 1, 3, top - 3]) & (top - 1)
    if roll < 0.55:
        width = rng.randrange(1, bits + 1)
        value = rng.getrandbits(width)
        return (-value) & (top - 1) if rng.random() < 0.5 else value
    return rng.getrandbits(bits)


def carry_cases(rng, count):
    """64-bit quotients and remainders whose negation carries out of the low word."""
    pairs = []
    for _ in range(count):
        high = rng.randrange(1, 1 << 31)
        pairs.append(((-(high << 32)) & M64, rng.choice([1, M64])))
        pairs.append(((high << 32) & M64, M64))
        divisor = (rng.randrange(8, 1 << 20) << 33) | rng.getrandbits(33)
        low = rng.randrange(1, divisor >> 32) << 32
        dividend = rng.randrange(0, 1 << 10) * divisor + low
        pairs.append(((-dividend) & M64, rng.choice([divisor, (-divisor) & M64])))
    return pairs


def srt_ending(a, d):
    """Last digit and final partial remainder of a radix-2 SRT divider of magnitudes a by d,
    with a carry-save remainder and the digit chosen from its top four bits. Used only to
    steer operands into the divider's corners; results still come from idiv_ref."""
    width = 67
    mask = (1 << width) - 1
    shift = 64 - d.bit_length()
    norm = d << shift
    entry = 1 << shift
    minus = ~norm & mask & (mask << shift)
    part_sum = part_carry = 0
    digit = None
    for i in range(a.bit_length() - 1, -1, -1):
        x = ((part_sum << 1) & mask) | ((a >> i & 1) << shift)
        y = (part_carry << 1) & mask
        top = ((x >> 63) + (y >> 63)) & 15
        if top < 8:
            digit, z, y = 1, minus, y | entry
        elif top == 15:
            digit, z = 0, 0
        else:
            digit, z = -1, norm
        part_sum = x ^ y ^ z
        part_carry = (((x & y) | (x & z) | (y & z)) << 1) & mask
    part = (part_sum + part_carry) & mask
    if part >> (width - 1):
        part -= 1 << width
    return digit, part >> shift


def divider_cases(rng, per_kind):
    """Integer divides whose last SRT digit is -1, 0 or 1, whose final remainder is restored,
    whose restored remainder is zero, and whose divisor has no or the most leading zeros."""
    rows = []
    for ifmt, bits in ((IFMT_W, 32), (IFMT_L, 64)):
        for ops in ((IDIVU, IREMU), (IDIV, IREM)):
            # signed forms draw magnitudes that stay magnitudes after the sign is applied
            limit = bits if ops[0] == IDIVU else bits - 1
            kinds = {"last -1": [], "last 0": [], "last 1": [], "restored": [],
                     "restored to zero": []}
            while min(len(found) for found in kinds.values()) < per_kind:
                mag_b = rng.getrandbits(rng.randrange(1, limit + 1)) or 1
                if rng.random() < 0.5:
                    mag_a = rng.randrange(0, (1 << limit) // mag_b) * mag_b
                else:
                    mag_a = rng.getrandbits(rng.randrange(1, limit + 1))
                digit, part = srt_ending(mag_a, mag_b)
                hits = ["last %d" % digit] if digit is not None else []
                if part < 0:
                    hits.append("restored")
                    if part == -mag_b:
                        hits.append("restored to zero")
                for kind in hits:
                    if len(kinds[kind]) < per_kind:
                        kinds[kind].append((mag_a, mag_b))
            pairs = [pair for found in kinds.values() for pair in found]
            top = 1 << (limit - 1)
            pairs += [(rng.getrandbits(limit), 1), (rng.getrandbits(limit), top),
                      (rng.getrandbits(limit - 1), top | rng.getrandbits(limit - 1)),
                      (top, top - 1), (top - 1, top)]
            for a, b in pairs:
                if ops[0] == IDIV:
                    a = (-a if rng.random() < 0.5 else a) & ((1 << bits) - 1)
                    b = (-b if rng.random() < 0.5 else b) & ((1 << bits) - 1)
                if bits == 32:
                    a |= rng.getrandbits(32) << 32
                    b |= rng.getrandbits(32) << 32
                for op in ops:
                    rows.append((op, 0, 0, ifmt, a, b, 0, idiv_ref(op, ifmt, a, b), 0))
    return rows

def rand_f2i_src(fmt, rng):
    """Values around the integer ranges: small, halves, and near 2**31, 2**32, 2**63, 2**64."""
    roll = rng.random()
    if roll < 0.3:
        return rand_float(fmt, rng)
    sign = rng.getrandbits(1)
    if roll < 0.55:
        e = fmt.bias + rng.choice([30, 31, 32, 62, 63, 64, 29, 33])
    else:
        e = fmt.bias + rng.randrange(-3, 66)
    frac = rand_frac(fmt, rng)
    if rng.random() < 0.2:
        frac = (1 << fmt.fbits) - 1 if rng.random() < 0.5 else 0
    return fmt.pack(sign, min(max(e, 1), fmt.emax - 1), frac)


def gen(rng, count, ops):
    rows = []
    for op in ops:
        if op in (IDIV, IDIVU, IREM, IREMU):
            for ifmt in (IFMT_W, IFMT_L):
                for _ in range(count[op]):
                    bits = 32 if ifmt == IFMT_W else 64
                    a = rand_int(rng, bits)
                    b = rand_int(rng, bits)
                    if rng.random() < 0.1:
                        b = 0
                    elif rng.random() < 0.08:
                        a, b = 1 << (bits - 1), (1 << bits) - 1
                    if bits == 32:
                        a |= rng.getrandbits(32) << 32
                        b |= rng.getrandbits(32) << 32
                    rows.append((op, 0, 0, ifmt, a, b, 0, idiv_ref(op, ifmt, a, b), 0))
            for a, b in carry_cases(rng, 8):
                rows.append((op, 0, 0, IFMT_L, a, b, 0, idiv_ref(op, IFMT_L, a, b), 0))
            continue
        for dbl in (0, 1):
            fmt = D if dbl else S
            for rm in range(5):
                if op in (F2I, I2F):
                    for ifmt in range(4):
                        for _ in range(count[op]):
                            if op == F2I:
                                a = box(fmt, rand_f2i_src(fmt, rng), rng)
                                res, flags = f2i_ref(dbl, rm, ifmt, a)
                            else:
                                bits = 32 if ifmt < 2 else 64
                                a = rand_int(rng, bits)
                                if bits == 32:
                                    a |= rng.getrandbits(32) << 32
                                res, flags = i2f_ref(dbl, rm, ifmt, a)
                            rows.append((op, dbl, rm, ifmt, a, 0, 0, res, flags))
                    continue
                if op in (MIN, MAX, EQ, LT, LE) and rm > 0:
                    continue
                for _ in range(count[op]):
                    if op == F2F:
                        src = S if dbl else D
                        a = box(src, rand_float(src, rng), rng)
                        res, flags = f2f_ref(dbl, rm, a)
                        rows.append((op, dbl, rm, 0, a, 0, 0, res, flags))
                        continue
                    xa = rand_float(fmt, rng)
                    if op in (ADD, SUB, MIN, MAX, EQ, LT, LE) and rng.random() < 0.6:
                        xb = rand_float(fmt, rng, near(fmt, xa, rng, fmt.fbits + 4))
                        if op in (EQ, LE, MIN, MAX) and rng.random() < 0.15:
                            xb = xa
                    elif op in (MADD, MSUB, NMSUB, NMADD, MUL) and rng.random() < 0.6:
                        xb = rand_float(fmt, rng, fmt.bias + rng.randrange(-40, 41))
                    else:
                        xb = rand_float(fmt, rng)
                    if op in (MUL, MADD, MSUB, NMSUB, NMADD, DIV) and rng.random() < 0.2:
                        # aim the product or quotient at the subnormal boundary
                        target = 1 + rng.randrange(-fmt.fbits - 3, 4)
                        ea = biased_exp(fmt, xa)
                        eb = target - ea + fmt.bias if op != DIV else ea - target + fmt.bias
                        xb = rand_float(fmt, rng, eb) if 0 < eb < fmt.emax else xb
                    if op in (ADD, SUB) and rng.random() < 0.1:
                        xa = rand_float(fmt, rng, rng.randrange(1, 4))
                        xb = rand_float(fmt, rng, rng.randrange(1, 4))
                    if op in (DIV, SQRT) and rng.random() < 0.15:
                        # zeros and infinities on both sides of a divide
                        xa = fmt.pack(rng.getrandbits(1), rng.choice([0, fmt.emax]), 0)
                        xb = fmt.pack(rng.getrandbits(1), rng.choice([0, fmt.emax]), 0)
                    if op == SQRT and rng.random() < 0.85:
                        xa &= ~(1 << (fmt.ebits + fmt.fbits))
                    xc = rand_float(fmt, rng)
                    if op in (MADD, MSUB, NMSUB, NMADD) and rng.random() < 0.6:
                        pe = biased_exp(fmt, xa) + biased_exp(fmt, xb) - fmt.bias
                        xc = rand_float(fmt, rng, pe + rng.randrange(-fmt.fbits - 4,
                                                                     fmt.fbits + 5))
                    sign_bit = 1 << (fmt.ebits + fmt.fbits)
                    if op in (ADD, SUB) and rng.random() < 0.08:
                        xb = xa ^ (sign_bit if op == ADD else 0)
                    if op in (MADD, MSUB, NMSUB, NMADD) and rng.random() < 0.12:
                        # An addend equal to the rounded product gives exact zeros and
                        # cancellation down to the rounding error of the product.
                        sf.set_rounding_mode(sf.RoundingMode(rng.randrange(5)))
                        prod = getattr(sf, ("f64_" if dbl else "f32_") + "mul")(
                            sf_float(fmt, xa), sf_float(fmt, xb))
                        xc = sf_bits(prod) ^ (sign_bit if rng.random() < 0.5 else 0)
                    a, b, c = box(fmt, xa, rng), box(fmt, xb, rng), box(fmt, xc, rng)
                    # compares, min and max get a random rounding mode, which they must ignore
                    use_rm = rng.randrange(5) if op in (MIN, MAX, EQ, LT, LE) else rm
                    res, flags = fp_ref(op, fmt, use_rm, a, b, c)
                    rows.append((op, dbl, use_rm, 0, a, b, c, res, flags))
    return rows


def boundary_values(fmt):
    one = fmt.bias
    values = []
    for sign in (0, 1):
        values += [
            fmt.pack(sign, 0, 0),
            fmt.pack(sign, fmt.emax, 0),
            fmt.pack(sign, 0, 1),
            fmt.pack(sign, 0, (1 << fmt.fbits) - 1),
            fmt.pack(sign, 1, 0),
            fmt.pack(sign, fmt.emax - 1, (1 << fmt.fbits) - 1),
            fmt.pack(sign, one, 0),
            fmt.pack(sign, one, 1 << (fmt.fbits - 1)),
        ]
    values.append(fmt.pack(0, fmt.emax, 1 << (fmt.fbits - 1)))
    values.append(fmt.pack(1, fmt.emax, 1))
    return values


def directed(rng):
    """Every pair of boundary values for the two-operand operations, and random triples."""
    rows = []
    for dbl in (0, 1):
        fmt = D if dbl else S
        values = boundary_values(fmt)
        for op in (ADD, SUB, MUL, DIV, MIN, MAX, EQ, LT, LE):
            for xa in values:
                for xb in values:
                    rm = rng.randrange(5)
                    a, b = (x if dbl else BOX | x for x in (xa, xb))
                    res, flags = fp_ref(op, fmt, rm, a, b, 0)
                    rows.append((op, dbl, rm, 0, a, b, 0, res, flags))
        for xa in values:
            rm = rng.randrange(5)
            a = xa if dbl else BOX | xa
            res, flags = fp_ref(SQRT, fmt, rm, a, 0, 0)
            rows.append((SQRT, dbl, rm, 0, a, 0, 0, res, flags))
            for ifmt in range(4):
                res, flags = f2i_ref(dbl, rm, ifmt, a)
                rows.append((F2I, dbl, rm, ifmt, a, 0, 0, res, flags))
            src = S if dbl else D
            xs = boundary_values(src)[values.index(xa)]
            a = BOX | xs if dbl else xs
            res, flags = f2f_ref(dbl, rm, a)
            rows.append((F2F, dbl, rm, 0, a, 0, 0, res, flags))
        for op in (MADD, MSUB, NMSUB, NMADD):
            for _ in range(len(values) ** 2):
                rm = rng.randrange(5)
                a, b, c = (rng.choice(values) for _ in range(3))
                if not dbl:
                    a, b, c = BOX | a, BOX | b, BOX | c
                res, flags = fp_ref(op, fmt, rm, a, b, c)
                rows.append((op, dbl, rm, 0, a, b, c, res, flags))
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--scale", type=float, default=1.0)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    rng = random.Random(args.seed)
    base = {
        ADD: 160, SUB: 160, MUL: 160, MADD: 160, MSUB: 120, NMSUB: 120, NMADD: 120,
        MIN: 300, MAX: 300, EQ: 300, LT: 300, LE: 300, F2F: 200, F2I: 60, I2F: 60,
        DIV: 30, SQRT: 30, IDIV: 60, IDIVU: 60, IREM: 60, IREMU: 60,
    }
    count = {op: max(1, int(n * args.scale)) for op, n in base.items()}
    rows = gen(rng, count, sorted(base)) + directed(rng)
    rows += divider_cases(rng, max(1, int(4 * args.scale)))
    rng.shuffle(rows)
    with open(args.out, "w", encoding="ascii") as out:
        for row in rows:
            out.write("%x %x %x %x %016x %016x %016x %016x %x\n" % row)
    print("wrote %d vectors to %s" % (len(rows), args.out))


if __name__ == "__main__":
    main()
