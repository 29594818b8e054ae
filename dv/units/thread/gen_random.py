#!/usr/bin/env python3
"""Random RV64IMA instruction stream that checks its final state against a Python model."""

import math
import random
import struct
import sys

MASK = (1 << 64) - 1
REGS = [r for r in range(5, 31) if r != 8]
BASE_REG = 8
DATA_BYTES = 256


def s64(x):
    x &= MASK
    return x - (1 << 64) if x >> 63 else x


def s32(x):
    x &= 0xFFFFFFFF
    return x - (1 << 32) if x >> 31 else x


def sx32(x):
    return s32(x) & MASK


def divide(op, a, b):
    word = op.endswith("w")
    if word:
        a32, b32 = a & 0xFFFFFFFF, b & 0xFFFFFFFF
        sa, sb = s32(a), s32(b)
        lo = -(1 << 31)
    else:
        a32, b32 = a, b
        sa, sb = s64(a), s64(b)
        lo = -(1 << 63)
    base = op[:-1] if word else op
    if base == "divu":
        r = MASK if b32 == 0 else a32 // b32
    elif base == "remu":
        r = a32 if b32 == 0 else a32 % b32
    elif b32 == 0:
        r = -1 if base == "div" else sa
    elif sa == lo and sb == -1:
        r = sa if base == "div" else 0
    else:
        q = abs(sa) // abs(sb)
        q = q if (sa < 0) == (sb < 0) else -q
        r = q if base == "div" else sa - q * sb
    return sx32(r) if word else r & MASK


ALU_R = {
    "add": lambda a, b: a + b,
    "sub": lambda a, b: a - b,
    "sll": lambda a, b: a << (b & 63),
    "slt": lambda a, b: int(s64(a) < s64(b)),
    "sltu": lambda a, b: int(a < b),
    "xor": lambda a, b: a ^ b,
    "srl": lambda a, b: a >> (b & 63),
    "sra": lambda a, b: s64(a) >> (b & 63),
    "or": lambda a, b: a | b,
    "and": lambda a, b: a & b,
    "addw": lambda a, b: sx32(a + b),
    "subw": lambda a, b: sx32(a - b),
    "sllw": lambda a, b: sx32(a << (b & 31)),
    "srlw": lambda a, b: sx32((a & 0xFFFFFFFF) >> (b & 31)),
    "sraw": lambda a, b: sx32(s32(a) >> (b & 31)),
    "mul": lambda a, b: a * b,
    "mulh": lambda a, b: (s64(a) * s64(b)) >> 64,
    "mulhsu": lambda a, b: (s64(a) * b) >> 64,
    "mulhu": lambda a, b: (a * b) >> 64,
    "mulw": lambda a, b: sx32(a * b),
}
DIVS = ["div", "divu", "rem", "remu", "divw", "divuw", "remw", "remuw"]
ALU_I = {"addi": "add", "slti": "slt", "sltiu": "sltu", "xori": "xor", "ori": "or", "andi": "and"}
SHIFT_I = {"slli": ("sll", 64), "srli": ("srl", 64), "srai": ("sra", 64),
           "slliw": ("sllw", 32), "srliw": ("srlw", 32), "sraiw": ("sraw", 32)}
LOADS = {"lb": (1, True), "lh": (2, True), "lw": (4, True), "ld": (8, False),
         "lbu": (1, False), "lhu": (2, False), "lwu": (4, False)}
STORES = {"sb": 1, "sh": 2, "sw": 4, "sd": 8}
AMOS = {
    "amoswap": lambda o, s, w: s,
    "amoadd": lambda o, s, w: o + s,
    "amoxor": lambda o, s, w: o ^ s,
    "amoand": lambda o, s, w: o & s,
    "amoor": lambda o, s, w: o | s,
    "amomin": lambda o, s, w: o if (s32(o) < s32(s) if w else s64(o) < s64(s)) else s,
    "amomax": lambda o, s, w: o if (s32(o) > s32(s) if w else s64(o) > s64(s)) else s,
    "amominu": lambda o, s, w: o if ((o & 0xFFFFFFFF) < (s & 0xFFFFFFFF) if w else o < s) else s,
    "amomaxu": lambda o, s, w: o if ((o & 0xFFFFFFFF) > (s & 0xFFFFFFFF) if w else o > s) else s,
}
BRANCHES = {
    "beq": lambda a, b: a == b,
    "bne": lambda a, b: a != b,
    "blt": lambda a, b: s64(a) < s64(b),
    "bge": lambda a, b: s64(a) >= s64(b),
    "bltu": lambda a, b: a < b,
    "bgeu": lambda a, b: a >= b,
}


def double_bits(value):
    if math.isnan(value):
        return CANONICAL_NAN
    return struct.unpack("<Q", struct.pack("<d", value))[0]


def bits_double(bits):
    return struct.unpack("<d", struct.pack("<Q", bits))[0]


def divide_double(a, b):
    if b == 0.0:
        if a == 0.0 or math.isnan(a):
            return math.nan
        return math.copysign(math.inf, a) * math.copysign(1.0, b)
    return a / b


def min_max(a, b, is_max):
    x, y = bits_double(a), bits_double(b)
    if math.isnan(x) and math.isnan(y):
        return CANONICAL_NAN
    if math.isnan(x):
        return b
    if math.isnan(y):
        return a
    if x == y:
        # -0 is below +0
        return a if (a >> 63) != is_max else b
    return a if (x > y) == is_max else b


def to_long(value):
    if math.isnan(value):
        return (1 << 63) - 1
    if value >= 2.0 ** 63:
        return (1 << 63) - 1
    if value < -(2.0 ** 63):
        return 1 << 63
    return int(value) & MASK


CANONICAL_NAN = 0x7FF8000000000000
FP_BINARY = {
    "fadd.d": lambda a, b: double_bits(bits_double(a) + bits_double(b)),
    "fsub.d": lambda a, b: double_bits(bits_double(a) - bits_double(b)),
    "fmul.d": lambda a, b: double_bits(bits_double(a) * bits_double(b)),
    "fdiv.d": lambda a, b: double_bits(divide_double(bits_double(a), bits_double(b))),
    "fmin.d": lambda a, b: min_max(a, b, False),
    "fmax.d": lambda a, b: min_max(a, b, True),
}
FP_COMPARE = {
    "feq.d": lambda x, y: int(x == y),
    "flt.d": lambda x, y: int(x < y),
    "fle.d": lambda x, y: int(x <= y),
}


class Model:
    def __init__(self, rng):
        self.x = [0] * 32
        self.f = [0] * 32
        self.mem = bytearray(rng.getrandbits(8) for _ in range(DATA_BYTES))

    def load(self, off, size, signed):
        v = int.from_bytes(self.mem[off:off + size], "little")
        if signed and v >> (8 * size - 1):
            v -= 1 << (8 * size)
        return v & MASK

    def store(self, off, size, v):
        self.mem[off:off + size] = (v & ((1 << (8 * size)) - 1)).to_bytes(size, "little")

    def set(self, r, v):
        if r:
            self.x[r] = v & MASK


class Generator:
    def __init__(self, seed, length):
        self.rng = random.Random(seed)
        self.length = length
        self.model = Model(self.rng)
        self.lines = []
        self.label = 0

    def value(self):
        r = self.rng
        kind = r.randrange(5)
        if kind == 0:
            return r.choice([0, 1, MASK, 1 << 63, (1 << 63) - 1, 0xFFFFFFFF, 0x80000000, 0x7FFFFFFF])
        if kind == 1:
            return r.randrange(0, 64)
        return r.getrandbits(64)

    def reg(self):
        return self.rng.choice(REGS)

    def src(self):
        return 0 if self.rng.randrange(12) == 0 else self.reg()

    def emit(self, text):
        self.lines.append("  " + text)

    def offset(self, size):
        return self.rng.randrange(0, DATA_BYTES // size) * size

    def one(self, allow_branch=True):
        r, m = self.rng, self.model
        kind = r.choices(["alu", "alui", "shift", "lui", "mul", "div", "load", "store", "amo",
                          "lrsc", "fmove", "fpu", "branch", "li"],
                         [20, 10, 6, 2, 6, 4, 14, 10, 5, 2, 4, 5, 6 if allow_branch else 0, 5])[0]
        if kind == "alu" or kind == "mul":
            ops = [o for o in ALU_R if o.startswith("mul") == (kind == "mul")]
            op, rd, a, b = r.choice(ops), self.reg(), self.src(), self.src()
            self.emit(f"{op} x{rd}, x{a}, x{b}")
            m.set(rd, ALU_R[op](m.x[a], m.x[b]))
        elif kind == "alui":
            op, rd, a = r.choice(list(ALU_I)), self.reg(), self.src()
            imm = r.randrange(-2048, 2048)
            self.emit(f"{op} x{rd}, x{a}, {imm}")
            m.set(rd, ALU_R[ALU_I[op]](m.x[a], imm & MASK))
            if r.randrange(4) == 0:
                imm = r.randrange(-2048, 2048)
                self.emit(f"addiw x{rd}, x{a}, {imm}")
                m.set(rd, sx32(m.x[a] + imm))
        elif kind == "shift":
            op, rd, a = r.choice(list(SHIFT_I)), self.reg(), self.src()
            base, width = SHIFT_I[op]
            sh = r.randrange(width)
            self.emit(f"{op} x{rd}, x{a}, {sh}")
            m.set(rd, ALU_R[base](m.x[a], sh))
        elif kind == "lui":
            rd, imm = self.reg(), r.randrange(1 << 20)
            self.emit(f"lui x{rd}, {imm:#x}")
            m.set(rd, sx32(imm << 12))
        elif kind == "div":
            op, rd, a, b = r.choice(DIVS), self.reg(), self.src(), self.src()
            self.emit(f"{op} x{rd}, x{a}, x{b}")
            m.set(rd, divide(op, m.x[a], m.x[b]))
        elif kind == "li":
            rd, v = self.reg(), self.value()
            self.emit(f"li x{rd}, {v:#x}")
            m.set(rd, v)
        elif kind == "load":
            op = r.choice(list(LOADS))
            size, signed = LOADS[op]
            rd, off = self.reg(), self.offset(size)
            self.emit(f"{op} x{rd}, {off}(x{BASE_REG})")
            m.set(rd, m.load(off, size, signed))
        elif kind == "store":
            op = r.choice(list(STORES))
            size = STORES[op]
            b, off = self.src(), self.offset(size)
            self.emit(f"{op} x{b}, {off}(x{BASE_REG})")
            m.store(off, size, m.x[b])
        elif kind == "amo":
            name = r.choice(list(AMOS))
            word = r.randrange(2) == 0
            size = 4 if word else 8
            rd, b, off = self.reg(), self.src(), self.offset(size)
            order = r.choice(["", "", ".aq", ".rl", ".aqrl"])
            self.emit(f"addi t6, x{BASE_REG}, {off}")
            self.emit(f"{name}.{'w' if word else 'd'}{order} x{rd}, x{b}, (t6)")
            old = m.load(off, size, word)
            m.store(off, size, AMOS[name](old, m.x[b], word) & MASK)
            m.set(rd, old)
        elif kind == "lrsc":
            word = r.randrange(2) == 0
            size = 4 if word else 8
            rd, rs, b, off = self.reg(), self.reg(), self.src(), self.offset(size)
            while rs == rd:
                rs = self.reg()
            sfx = "w" if word else "d"
            self.emit(f"addi t6, x{BASE_REG}, {off}")
            self.emit(f"lr.{sfx} x{rd}, (t6)")
            m.set(rd, m.load(off, size, word))
            self.emit(f"sc.{sfx} x{rs}, x{b}, (t6)")
            m.store(off, size, m.x[b])
            m.set(rs, 0)
        elif kind == "fmove":
            fr, a, rd = r.randrange(32), self.src(), self.reg()
            self.emit(f"fmv.d.x f{fr}, x{a}")
            m.f[fr] = m.x[a]
            fn = r.choice(["fsgnj.d", "fsgnjn.d", "fsgnjx.d"])
            fs2 = r.randrange(32)
            self.emit(f"{fn} f{fr}, f{fr}, f{fs2}")
            sa, sb = m.f[fr] >> 63, m.f[fs2] >> 63
            sign = {"fsgnj.d": sb, "fsgnjn.d": sb ^ 1, "fsgnjx.d": sa ^ sb}[fn]
            m.f[fr] = (m.f[fr] & ((1 << 63) - 1)) | (sign << 63)
            self.emit(f"fmv.x.d x{rd}, f{fr}")
            m.set(rd, m.f[fr])
        elif kind == "fpu":
            self.fpu_op()
        else:
            op, a, b = r.choice(list(BRANCHES)), self.src(), self.src()
            self.label += 1
            name = f".Lskip{self.label}"
            self.emit(f"{op} x{a}, x{b}, {name}")
            taken = BRANCHES[op](m.x[a], m.x[b])
            if taken:
                saved = self.model
                shadow = Model(random.Random(0))
                shadow.x, shadow.f, shadow.mem = list(saved.x), list(saved.f), bytearray(saved.mem)
                self.model = shadow
                self.one(allow_branch=False)
                self.model = saved
            else:
                self.one(allow_branch=False)
            self.lines.append(f"{name}:")

    def fpu_op(self):
        r, m = self.rng, self.model
        kind = r.randrange(4)
        if kind == 0:
            fd, a = r.randrange(32), self.src()
            self.emit(f"fcvt.d.l f{fd}, x{a}")
            m.f[fd] = double_bits(float(s64(m.x[a])))
        elif kind == 1:
            op = r.choice(list(FP_BINARY))
            fd, fa, fb = r.randrange(32), r.randrange(32), r.randrange(32)
            self.emit(f"{op} f{fd}, f{fa}, f{fb}")
            m.f[fd] = FP_BINARY[op](m.f[fa], m.f[fb])
        elif kind == 2:
            op = r.choice(list(FP_COMPARE))
            rd, fa, fb = self.reg(), r.randrange(32), r.randrange(32)
            self.emit(f"{op} x{rd}, f{fa}, f{fb}")
            m.set(rd, FP_COMPARE[op](bits_double(m.f[fa]), bits_double(m.f[fb])))
        else:
            rd, fa = self.reg(), r.randrange(32)
            self.emit(f"fcvt.l.d x{rd}, f{fa}, rtz")
            m.set(rd, to_long(bits_double(m.f[fa])))

    def program(self):
        out = ['#include "isa_test.h"', "", "  TEST_BEGIN", "  li t0, 1 << 13", "  csrs mstatus, t0",
               "  la x8, data"]
        if self.rng_seed % 2:
            # odd seeds address the data through a hashed placement tag
            out += ["  li t0, 1 << 21", "  add x8, x8, t0"]
        # software interrupts may arrive at any instruction; the handler only uses x1, x2, x4
        out += ["  la x1, irq_handler", "  csrw mtvec, x1", "  li x1, 8", "  csrs mie, x1",
                "  csrs mstatus, x1"]
        for r in REGS:
            out.append(f"  li x{r}, 0")
        for f in range(32):
            out.append(f"  fmv.d.x f{f}, x0")
        for _ in range(self.length):
            self.one()
        out += self.lines
        # compare the final state with the model
        for r in REGS:
            out.append(f"  li gp, {r}")
            out.append(f"  li t6, {self.model.x[r]:#x}")
            out.append(f"  bne x{r}, t6, fail")
        for f in range(32):
            out.append(f"  li gp, {0x80 + f}")
            out.append(f"  fmv.x.d t0, f{f}")
            out.append(f"  li t6, {self.model.f[f]:#x}")
            out.append("  bne t0, t6, fail")
        for off in range(0, DATA_BYTES, 8):
            out.append(f"  li gp, {0x100 + off // 8}")
            out.append(f"  ld t0, {off}(x8)")
            out.append(f"  li t6, {self.model.load(off, 8, False):#x}")
            out.append("  bne t0, t6, fail")
        out += ["  j pass", "", "  .align 2", "irq_handler:", "  csrr x1, mcause",
                "  bgez x1, irq_fail", "  csrr x2, mhartid", "  andi x2, x2, 31", "  li x1, 1",
                "  sll x1, x1, x2", "  li x4, MSIP_CLEAR", "  sw x1, 0(x4)", "  fence", "  mret",
                "irq_fail:", "  andi x1, x1, 0xFF", "  li gp, 0xE0000", "  or gp, gp, x1",
                "  j fail", "", "  TEST_END", "", "  .data", "  .align 6", "data:"]
        initial = Model(random.Random(self.rng_seed)).mem
        for off in range(0, DATA_BYTES, 8):
            out.append(f"  .dword {int.from_bytes(initial[off:off + 8], 'little'):#x}")
        return "\n".join(out) + "\n"


def main():
    seed = int(sys.argv[1])
    length = int(sys.argv[2]) if len(sys.argv) > 2 else 400
    gen = Generator(seed, length)
    gen.rng_seed = seed
    sys.stdout.write(gen.program())


if __name__ == "__main__":
    main()
