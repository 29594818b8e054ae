#!/usr/bin/env python3
"""Expected final memory of the top-level test programs.

Each generator recomputes what a program must leave in local memory, from its
symbols and the build's sizes, and writes "offset value" lines of 32-bit words
for the harness to compare through the memory window.
"""
import argparse
import cmath
import math
import os
import re
import struct
import sys

MASK64 = (1 << 64) - 1
REGS_H = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "sw", "alp_regs.h")


def header_value(name):
    """A plain value of the register header that software is given."""
    with open(REGS_H) as f:
        m = re.search(r"^#define %s\s+(0x[0-9A-Fa-f]+|\d+)\s*$" % name, f.read(), re.M)
    if not m:
        sys.exit("%s: no plain value for %s" % (REGS_H, name))
    return int(m.group(1), 0)


OFFSET_MASK = header_value("ALP_OFFSET_MASK")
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


def double_bits(x):
    return struct.unpack("<Q", struct.pack("<d", x))[0]


def int32(x):
    x &= 0xFFFFFFFF
    return x - (1 << 32) if x >> 31 else x


FFT_LOG2 = 9
FFT_SERIES_TERMS = 9
FFT_TWO_PI = 2.0 * math.pi
# largest distance allowed between the program's transform and a direct DFT, in either part
FFT_TOLERANCE = 1e-9


def fft_input(points):
    out = []
    for n in range(points):
        r = mix(0xFF70000000 + n)
        out.append(complex(int32(r) / 2147483648.0, int32(r >> 32) / 2147483648.0))
    return out


def fft_series(m, points):
    # cosine and sine of the first octant, one rounding at a time as the program does
    x = FFT_TWO_PI * float(m) / float(points)
    x2 = x * x
    term_c, term_s, c, s = 1.0, x, 1.0, x
    for n in range(1, FFT_SERIES_TERMS + 1):
        term_c = -term_c * x2 / float((2 * n - 1) * (2 * n))
        term_s = -term_s * x2 / float((2 * n) * (2 * n + 1))
        c = c + term_c
        s = s + term_s
    return c, s


def fft_twiddle(octant, k, points):
    eighth = points // 8
    past_quarter = k >= 2 * eighth
    r = k - 2 * eighth if past_quarter else k
    mirrored = r > eighth
    c, s = octant[2 * eighth - r if mirrored else r]
    if mirrored:
        c, s = s, c
    if past_quarter:
        c, s = -s, c
    return c, -s


def fft_transform(points, log2):
    # pairs of floats rather than complex numbers, so that every rounding is the program's
    octant = [fft_series(m, points) for m in range(points // 8 + 1)]
    twiddles = [fft_twiddle(octant, k, points) for k in range(points // 2)]
    data = fft_input(points)
    a = []
    for i in range(points):
        j = int(format(i, f"0{log2}b")[::-1], 2)
        a.append([data[j].real, data[j].imag])
    for stage in range(log2):
        half = 1 << stage
        for j in range(points // 2):
            pos = j & (half - 1)
            top = ((j >> stage) << (stage + 1)) | pos
            f_re, f_im = twiddles[pos << (log2 - 1 - stage)]
            x_re, x_im = a[top]
            y_re, y_im = a[top + half]
            t_re = f_re * y_re - f_im * y_im
            t_im = f_re * y_im + f_im * y_re
            a[top] = [x_re + t_re, x_im + t_im]
            a[top + half] = [x_re - t_re, x_im - t_im]
    return octant, twiddles, a


def fft_reference_check(points, twiddles, result):
    data = fft_input(points)
    roots = [cmath.exp(-2j * math.pi * k / points) for k in range(points)]
    worst_twiddle = max(abs(complex(*twiddles[k]) - roots[k]) for k in range(points // 2))
    worst = 0.0
    for k in range(points):
        total = 0j
        for n in range(points):
            total += data[n] * roots[(n * k) % points]
        worst = max(worst, abs(total.real - result[k][0]), abs(total.imag - result[k][1]))
    if worst > FFT_TOLERANCE or worst_twiddle > FFT_TOLERANCE:
        sys.exit(f"fft: the expected transform is {worst:.3g} and a twiddle {worst_twiddle:.3g} away from "
                 f"the direct DFT, above {FFT_TOLERANCE:g}")


def fft(lay):
    points = 1 << FFT_LOG2
    octant, twiddles, result = fft_transform(points, FFT_LOG2)
    fft_reference_check(points, twiddles, result)
    for m, (c, s) in enumerate(octant):
        lay.put64(lay.offset("fft_octant") + 16 * m, double_bits(c))
        lay.put64(lay.offset("fft_octant") + 16 * m + 8, double_bits(s))
    for k, (re, im) in enumerate(result):
        lay.put64(lay.offset("fft_data") + 16 * k, double_bits(re))
        lay.put64(lay.offset("fft_data") + 16 * k + 8, double_bits(im))


BFS_VERTICES = 1024
BFS_MAX_DEGREE = 5
BFS_LONG_EDGE_ONE_IN = 16
BFS_LOCAL_SPAN = 12
BFS_MAX_LEVELS = 32
BFS_ROOT = 0
BFS_NONE = 0xFFFFFFFF


def bfs_graph():
    adjacency = []
    for v in range(BFS_VERTICES):
        edges = []
        for i in range(1 + mix(0xBF5000000000 + v) % BFS_MAX_DEGREE):
            r = mix(0xBF5100000000 + (v << 3) + i)
            if r % BFS_LONG_EDGE_ONE_IN == 0:
                edges.append((r >> 32) % BFS_VERTICES)
            else:
                edges.append((v + 1 + (r >> 32) % BFS_LOCAL_SPAN) % BFS_VERTICES)
        adjacency.append(edges)
    return adjacency


def bfs_levels(adjacency):
    level = [None] * BFS_VERTICES
    level[BFS_ROOT] = 0
    frontier = [BFS_ROOT]
    while frontier:
        following = []
        for u in frontier:
            for v in adjacency[u]:
                if level[v] is None:
                    level[v] = level[u] + 1
                    following.append(v)
        frontier = following
    return level


def bfs(lay):
    adjacency = bfs_graph()
    level = bfs_levels(adjacency)
    reached = [v for v in range(BFS_VERTICES) if level[v] is not None]
    depth = max(level[v] for v in reached)
    if depth >= BFS_MAX_LEVELS - 1:
        sys.exit(f"bfs: the graph is {depth} levels deep, more than the program keeps")
    for v in range(BFS_VERTICES):
        lay.put32(lay.offset("bfs_level") + 4 * v, BFS_NONE if level[v] is None else level[v])
    digest = 0
    for v in reached:
        digest ^= mix(v)
    base = lay.offset("bfs_stats")
    lay.put64(base, sum(len(adjacency[u]) for u in reached))
    lay.put64(base + 8, len(reached))
    lay.put64(base + 16, digest)
    lay.put32(base + 24, depth)
    for d in range(BFS_MAX_LEVELS):
        lay.put32(base + 28 + 4 * d, sum(1 for v in reached if level[v] == d))


def bfs_parent_check(lay, dump, name):
    """Every dumped parent must sit one level above its vertex and own an edge to it."""
    words = {}
    for line in open(dump):
        parts = line.split()
        if len(parts) == 2:
            words[int(parts[0], 16)] = int(parts[1], 16)
    adjacency = bfs_graph()
    level = bfs_levels(adjacency)
    base = lay.offset("bfs_parent")
    bad = []
    for v in range(BFS_VERTICES):
        p = words.get(base + 4 * v)
        if v == BFS_ROOT:
            ok = p == BFS_ROOT
        elif level[v] is None:
            ok = p == BFS_NONE
        else:
            ok = p is not None and p < BFS_VERTICES and level[p] == level[v] - 1 and v in adjacency[p]
        if not ok:
            bad.append((v, p))
    for v, p in bad[:10]:
        shown = "missing" if p is None else f"{p:#x}"
        print(f"ERROR bfs parent of vertex {v} is {shown}, at level {level[v]}")
    if bad:
        print(f"FAIL {name}: {len(bad)} of {BFS_VERTICES} parents invalid")
        return 1
    print(f"bfs parents: {BFS_VERTICES} checked, all valid")
    return 0


LITMUS_PAIRS = 4
LITMUS_MP_ROUNDS = 128
LITMUS_SB_ROUNDS = 128


def litmus(lay):
    # every round completed and no forbidden outcome, the allowed ones vary from run to run
    for p in range(LITMUS_PAIRS):
        lay.put32(lay.offset("mp_outcome") + 64 * p, LITMUS_MP_ROUNDS)
        lay.put32(lay.offset("mp_outcome") + 64 * p + 4, 0)
        lay.put32(lay.offset("sb_outcome") + 64 * p, LITMUS_SB_ROUNDS)
        lay.put32(lay.offset("sb_outcome") + 64 * p + 4, 0)


def mul_form(form, a, b):
    def signed(v):
        return v - (1 << 64) if v >> 63 else v

    if form == "mul":
        return (a * b) & MASK64
    if form == "mulh":
        return ((signed(a) * signed(b)) >> 64) & MASK64
    if form == "mulhsu":
        return ((signed(a) * b) >> 64) & MASK64
    if form == "mulhu":
        return ((a * b) >> 64) & MASK64
    low = (a * b) & 0xFFFFFFFF
    return (low - (1 << 32) if low >> 31 else low) & MASK64


MUL_OPERANDS = [0x9E3779B97F4A7C15, 0xC2B2AE3D27D4EB4F, 0x165667B19E3779F9, 0xFFFFFFFFFFFFFFFB]
# the two blocks of the stream as (form, first operand, second operand), one per destination
MUL_BLOCKS = [
    [("mul", 0, 1), ("mulh", 1, 2), ("mulhsu", 2, 3), ("mulhu", 3, 0),
     ("mulw", 0, 2), ("mulhu", 1, 3), ("mulh", 2, 0), ("mul", 3, 1)],
    [("mul", 3, 0), ("mulh", 0, 2), ("mulhsu", 1, 3), ("mulhu", 2, 0),
     ("mulw", 3, 1), ("mulhu", 0, 1), ("mulh", 1, 2), ("mul", 2, 3)],
]


def mul_late(lay):
    # each run keeps its four answers and the last product written to each destination
    out = lay.offset("mul_late_out")
    streams = [0, 2, 4, 6, 8, 10, 12, 14, 16, 20, 24, 32, 48, 64]
    near = len(streams)
    for run, length in enumerate(streams + [64]):
        base = out + run * 16 * 8
        for i in range(4):
            lay.put64(base + 8 * i, 0 if run == near else 0x1000000000000001 * (i + 3))
        products = [0] * 8
        for i in range(length):
            form, a, b = MUL_BLOCKS[(i // 8) % 2][i % 8]
            products[i % 8] = mul_form(form, MUL_OPERANDS[a], MUL_OPERANDS[b])
        for d in range(8):
            lay.put64(base + 8 * (4 + d), products[d])
    chain = MUL_OPERANDS[1]
    for _ in range(32):
        chain = (chain * MUL_OPERANDS[0]) & MASK64
    lay.put64(lay.offset("mul_chain_out"), chain)


def none(lay):
    pass


GENERATORS = {"e2e": e2e, "stream": stream, "atomics": atomics, "fft": fft, "bfs": bfs, "litmus": litmus,
              "mul_late": mul_late}

# results with more than one right answer, written out by the harness and checked after the run
DUMPS = {"bfs": [("bfs_parent", 4 * BFS_VERTICES)]}
VERIFIERS = {"bfs": bfs_parent_check}


def main():
    ap = argparse.ArgumentParser(prefix_chars="-+")
    ap.add_argument("test")
    ap.add_argument("--sym", required=True)
    ap.add_argument("--config", default="full", choices=sorted(CONFIGS))
    ap.add_argument("--out", help="expected words")
    ap.add_argument("--regions-out", help="regions for the harness to write out after the run")
    ap.add_argument("--verify-dump", help="check the words that the harness wrote out")
    ap.add_argument("--name", help="test name for the verdict of --verify-dump")
    ap.add_argument("+bank_defect", dest="bank_defect", type=lambda s: int(s, 0), default=0)
    ap.add_argument("+quad_defect", dest="quad_defect", type=lambda s: int(s, 0), default=0)
    args, _ = ap.parse_known_args(normalize(sys.argv[1:]))
    lay = Layout(args)
    if args.verify_dump:
        return VERIFIERS[args.test](lay, args.verify_dump, args.name or args.test)
    GENERATORS.get(args.test, none)(lay)
    if args.out:
        with open(args.out, "w") as out:
            for off in sorted(lay.words):
                out.write(f"{off:08x} {lay.words[off]:08x}\n")
    if args.regions_out:
        with open(args.regions_out, "w") as out:
            for name, size in DUMPS.get(args.test, []):
                out.write(f"{lay.offset(name):08x} {size:x}\n")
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
