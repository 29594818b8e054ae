#!/usr/bin/env python3
"""FPU vectors whose significand sums carry or borrow across every position of the wide add.

The operand pairs sweep the distance between the two significands over the whole width of
the sum, with runs of ones that end a carry chain at every bit, in both signs, for FADD, FSUB
and the four fused forms. Expected results come from SoftFloat (softfloatpy). The lines have
the format of gen_vectors.py.
"""

import argparse
import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import gen_vectors as gv  # noqa: E402

FUSED = (gv.MADD, gv.MSUB, gv.NMSUB, gv.NMADD)


class Sweep:
    def __init__(self, rng):
        self.rng = rng
        self.rows = []
        self.rm = 0

    def next_rm(self):
        self.rm = (self.rm + 1) % 5
        return self.rm

    def bits(self, fmt, sign, lsb, sig):
        """Bits of sign * sig * 2^lsb, sig a normal significand of fmt.precision bits."""
        biased = lsb + fmt.bias + fmt.fbits
        assert sig >> fmt.fbits == 1 and 0 < biased < fmt.emax, (sig, lsb)
        bits = fmt.pack(sign, biased, sig & ((1 << fmt.fbits) - 1))
        return bits if fmt.dbl else gv.BOX | bits

    def add(self, op, fmt, a, b, c=0):
        rm = self.next_rm()
        res, flags = gv.fp_ref(op, fmt, rm, a, b, c)
        self.rows.append((op, int(fmt.dbl), rm, 0, a, b, c, res, flags))

    def one(self, fmt):
        return self.bits(fmt, 0, -fmt.fbits, 1 << fmt.fbits)

    def pairs(self, fmt, a_sig, b_sig, distance, a_lsb, ops=(gv.ADD, gv.SUB), signs=range(4)):
        """b's top sits distance places below a's top; every sign pair, through every op."""
        for op in ops:
            for s in signs:
                a = self.bits(fmt, s & 1, a_lsb, a_sig)
                b = self.bits(fmt, s >> 1, a_lsb - distance, b_sig)
                if op in FUSED:
                    self.add(op, fmt, a, self.one(fmt), b)
                else:
                    self.add(op, fmt, a, b)


def add_sweeps(sweep, fmt, density):
    """Sums of two values with every distance between their significands."""
    p = fmt.fbits + 1
    one, ones, one_ulp = 1 << (p - 1), (1 << p) - 1, (1 << (p - 1)) + 1
    shapes = [(one, ones), (ones, one), (ones, ones), (one, one), (one_ulp, ones), (ones, one_ulp),
              (one_ulp, one), (one, one_ulp)]
    a_lsb = 1 - fmt.fbits
    for distance in range(-(2 * p + 8), 3 * p + 9):
        for a_sig, b_sig in shapes:
            sweep.pairs(fmt, a_sig, b_sig, distance, a_lsb)
            if sweep.rng.random() < density:
                sweep.pairs(fmt, a_sig, b_sig, distance, a_lsb, ops=(sweep.rng.choice(FUSED),),
                            signs=(sweep.rng.randrange(4),))
    # leading one and k trailing ones, against a one at and around the lowest of them
    for k in range(p):
        for shift in range(-3, 4):
            sweep.pairs(fmt, one | ((1 << k) - 1), one, p - 1 + shift, a_lsb)
            sweep.pairs(fmt, one, one | ((1 << k) - 1), -(p - 1 + shift), a_lsb)
    for k in range(p):
        for distance in range(-(2 * p + 8), 3 * p + 9):
            sweep.pairs(fmt, one | ((1 << k) - 1), sweep.rng.choice((one, ones, one_ulp)), distance, a_lsb,
                        ops=(sweep.rng.choice((gv.ADD, gv.SUB)),), signs=(sweep.rng.randrange(4),))
    # the same near the subnormal boundary, where the sum is normalized only part of the way
    for distance in range(-(p + 4), 2 * p + 5):
        low = 1 - fmt.bias - fmt.fbits + max(0, distance) + sweep.rng.randrange(3)
        a_sig, b_sig = sweep.rng.choice(shapes)
        sweep.pairs(fmt, a_sig, b_sig, distance, low, signs=(sweep.rng.randrange(4),))


def run_significand(rng, p):
    """A significand made of a few runs of ones, with its leading one."""
    sig = 1 << (p - 1)
    for _ in range(rng.randrange(1, 4)):
        length = rng.randrange(1, p)
        start = rng.randrange(0, p - 1)
        sig |= ((1 << length) - 1) << start
    return sig & ((1 << p) - 1)


def random_runs(sweep, fmt, count):
    p = fmt.fbits + 1
    rng = sweep.rng
    for _ in range(count):
        op = rng.choice((gv.ADD, gv.SUB, gv.ADD, gv.SUB) + FUSED)
        distance = rng.randrange(-(2 * p + 8), 3 * p + 9)
        sweep.pairs(fmt, run_significand(rng, p), run_significand(rng, p), distance, 1 - fmt.fbits,
                    ops=(op,), signs=(rng.randrange(4),))


def product_sweeps(sweep, fmt, random_products):
    """Fused sums with real products: two runs of ones, and complements of random products."""
    p = fmt.fbits + 1
    rng = sweep.rng
    for u in range(1, p):
        for v in range(1, u + 1):
            # (2^u + 1)(2^v - 1) has ones at [0, v) and [u, u + v)
            a_sig = ((1 << u) + 1) << (p - 1 - u)
            b_sig = ((1 << v) - 1) << (p - v)
            lsb = (p - 1 - u) + (p - v) - 2 * fmt.fbits
            low_run, high_run = lsb, lsb + u
            places = [low_run, low_run - 1, high_run, lsb - p, rng.randrange(lsb - p, lsb + 3 * p)]
            for place in places:
                op = rng.choice(FUSED)
                signs = rng.randrange(8)
                a = sweep.bits(fmt, signs & 1, -fmt.fbits, a_sig)
                b = sweep.bits(fmt, (signs >> 1) & 1, -fmt.fbits, b_sig)
                c = sweep.bits(fmt, signs >> 2, place - fmt.fbits, 1 << fmt.fbits)
                sweep.add(op, fmt, a, b, c)
    for _ in range(random_products):
        a_sig = rng.getrandbits(p - 1) | 1 << (p - 1)
        b_sig = rng.getrandbits(p - 1) | 1 << (p - 1)
        product = a_sig * b_sig
        low = (product & -product).bit_length() - 1
        lsb = -2 * fmt.fbits
        for width in range(1, p + 1):
            # c completes the product's low bits to a power of two, or cancels them
            part = product & ((1 << (low + width)) - 1)
            for sign, magnitude in ((0, (1 << (low + width)) - part), (1, part)):
                if magnitude == 0:
                    continue
                zeros = (magnitude & -magnitude).bit_length() - 1
                span = magnitude.bit_length() - zeros
                sig = (magnitude >> zeros) << (p - span)
                op = rng.choice(FUSED)
                signs = rng.randrange(4)
                a = sweep.bits(fmt, signs & 1, -fmt.fbits, a_sig)
                b = sweep.bits(fmt, signs >> 1, -fmt.fbits, b_sig)
                product_sign = (signs & 1) ^ (signs >> 1) ^ (op in (gv.NMSUB, gv.NMADD))
                addend_sign = product_sign ^ sign ^ (op in (gv.MSUB, gv.NMADD))
                c = sweep.bits(fmt, addend_sign, lsb + zeros - (p - span), sig)
                sweep.add(op, fmt, a, b, c)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--scale", type=float, default=1.0)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    gv.sf.set_tininess_mode(gv.sf.TininessMode.AFTER_ROUNDING)
    sweep = Sweep(random.Random(args.seed))
    for fmt in (gv.S, gv.D):
        add_sweeps(sweep, fmt, 0.25)
        random_runs(sweep, fmt, int(8000 * args.scale))
        product_sweeps(sweep, fmt, int(60 * args.scale))
    sweep.rng.shuffle(sweep.rows)
    with open(args.out, "w", encoding="ascii") as out:
        for row in sweep.rows:
            out.write("%x %x %x %x %016x %016x %016x %016x %x\n" % row)
    print("wrote %d carry vectors to %s" % (len(sweep.rows), args.out))


if __name__ == "__main__":
    main()
