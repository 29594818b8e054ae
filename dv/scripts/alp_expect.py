#!/usr/bin/env python3
"""Expected final memory of the top-level test programs.

Each generator recomputes what a program must leave in local memory, from its
symbols and the build's sizes, and writes "offset value" lines of 32-bit words
for the harness to compare through the memory window.
"""
import argparse
import struct
import sys

MASK64 = (1 << 64) - 1
OFFSET_MASK = (1 << 21) - 1
CONFIGS = {"full": (8, 8, 262144), "reduced": (2, 2, 16384)}


def symbols(path):
    table = {}
    for line in open(path):
        parts = line.split()
        if len(parts) == 3:
            table[parts[2]] = int(parts[0], 16)
    return table


def mix(x):
    x &= MASK64
    x ^= x >> 31
    x = (x * 0x7FB5D329728EA185) & MASK64
    x ^= x >> 27
    x = (x * 0x81DADEF4BC2DD44D) & MASK64
    x ^= x >> 33
    return x


class Layout:
    def __init__(self, args):
        quads, banks, bank_bytes = CONFIGS[args.config]
        self.sym = symbols(args.sym)
        good = sum(1 for b in range(banks) if not (args.bank_defect >> b) & 1)
        self.mem_size = good * bank_bytes
        self.threads = [t for t in range(4 * quads) if not (args.quad_defect >> (t // 4)) & 1]
        self.words = {}

    def offset(self, name):
        return self.sym[name] & OFFSET_MASK

    def put64(self, offset, value):
        self.words[offset] = value & 0xFFFFFFFF
        self.words[offset + 4] = (value >> 32) & 0xFFFFFFFF

    def put32(self, offset, value):
        self.words[offset] = value & 0xFFFFFFFF


def e2e(lay):
    words = 16

    def value(t, i, kind):
        return mix((kind << 40) ^ (t << 20) ^ i ^ 0x5EED0000000000)

    for t in lay.threads:
        for kind, name in enumerate(["priv", "named", "grouped", "hashed"]):
            for i in range(words):
                lay.put64(lay.offset(name) + (t * words + i) * 8, value(t, i, kind))
        u = lay.threads[(lay.threads.index(t) + 1) % len(lay.threads)]
        for i in range(8):
            lay.put64(lay.offset("cross") + (t * 8 + i) * 8, value(u, i, 3) + value(u, i + 8, 1) * 3)
    page = 4096
    first = (lay.offset("__image_end") + page - 1) & ~(page - 1)
    for base in range(first, lay.mem_size, page):
        for off in (base + 64 * ((base // page) % 64), base + page - 8):
            lay.put64(off, mix(off))


def stream(lay):
    per_thread = 32
    n = 32 * per_thread
    done = set(i for t in lay.threads for i in range(t * per_thread, (t + 1) * per_thread))
    # copy, scale, add and triad leave c = 4i, b = 3i and a = 15i
    for name, factor in (("stream_a", 15.0), ("stream_b", 3.0), ("stream_c", 4.0)):
        for i in sorted(done):
            lay.put64(lay.offset(name) + 8 * i, struct.unpack("<Q", struct.pack("<d", factor * i))[0])


def atomics(lay):
    iters = 8
    values = [mix(t << 8 | k) for t in lay.threads for k in range(iters)]
    m32 = 0xFFFFFFFF

    def s64(v):
        return v - (1 << 64) if v >> 63 else v

    def s32(v):
        v &= m32
        return v - (1 << 32) if v >> 31 else v

    and64, or64, and32, or32 = MASK64, 0, m32, 0
    add64 = xor64 = add32 = xor32 = 0
    for v in values:
        add64 = (add64 + v) & MASK64
        xor64 ^= v
        and64 &= v | 0xFFFF0000FFFF0000
        or64 |= v & 0x0000FFFF0000FFFF
        add32 = (add32 + v) & m32
        xor32 ^= v & m32
        and32 &= (v | 0xFFFF0000) & m32
        or32 |= v & 0xFFFF
    d = [None, add64, xor64, and64, or64,
         min([s64(v) for v in values] + [(1 << 63) - 1]) & MASK64,
         max([s64(v) for v in values] + [-(1 << 63)]) & MASK64,
         min(values + [MASK64]), max(values + [0])]
    w = [None, add32, xor32, and32, or32,
         min([s32(v) for v in values] + [0x7FFFFFFF]) & m32,
         max([s32(v) for v in values] + [-(1 << 31)]) & m32,
         min([v & m32 for v in values] + [m32]), max([v & m32 for v in values] + [0])]
    base = lay.offset("counters")
    for k in range(1, 9):
        lay.put64(base + 8 * k, d[k])
        lay.put32(base + 80 + 4 * k, w[k])
    lay.put64(base + 72, len(values))
    lay.put32(base + 116, len(values))
    lay.put64(base + 120, sum(values) & MASK64)
    x = 0
    for v in values:
        x ^= v
    lay.put64(base + 128, x)


def none(lay):
    pass


GENERATORS = {"e2e": e2e, "stream": stream, "atomics": atomics}


def main():
    ap = argparse.ArgumentParser(prefix_chars="-+")
    ap.add_argument("test")
    ap.add_argument("--sym", required=True)
    ap.add_argument("--config", default="full", choices=sorted(CONFIGS))
    ap.add_argument("--out", required=True)
    ap.add_argument("+bank_defect", dest="bank_defect", type=lambda s: int(s, 0), default=0)
    ap.add_argument("+quad_defect", dest="quad_defect", type=lambda s: int(s, 0), default=0)
    args, _ = ap.parse_known_args(normalize(sys.argv[1:]))
    lay = Layout(args)
    GENERATORS.get(args.test, none)(lay)
    with open(args.out, "w") as out:
        for off in sorted(lay.words):
            out.write(f"{off:08x} {lay.words[off]:08x}\n")
    return 0


def normalize(argv):
    # harness-style +name=value options become two arguments
    out = []
    for a in argv:
        if a.startswith("+") and "=" in a:
            out.extend(a.split("=", 1))
        else:
            out.append(a)
    return out


if __name__ == "__main__":
    sys.exit(main())
