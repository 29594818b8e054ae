#!/usr/bin/env python3
"""Random per-hart instruction streams for the cluster and the instruction-set reference.

Each stream is straight-line code with short forward branches. Hart h runs
stream h % STREAMS from its own seed, over a data region that it alone touches,
so the program is free of data races and the image stays small enough for a
quick boot load. The region is reached through a placement tag chosen per hart.
At the end the hart stores its registers into the region, which the final
memory comparison reads.

After the random part, every item of the coverage goals (FP operation, format
and rounding mode, multiply and divide corners, AMO kind and width, LR/SC
outcome) that the seed has not produced yet is appended to one of the streams,
so that each seed covers all of them.
"""
import argparse
import collections
import random
import struct

REGION_BYTES = 1024
DATA_BYTES = 512
TAGS = [0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15]
TAG_SHIFT = 21

# s11 holds the region base and s10 the seed; sp, gp, tp and ra belong to the runtime
BASE = "s11"
SEED = "s10"
STREAMS = 8
LENGTH = 160
REGS = ["t0", "t1", "t2", "s0", "s1", "a0", "a1", "a2", "a3", "a4", "a5", "a6", "a7",
        "s2", "s3", "s4", "s5", "s6", "s7", "s8", "s9", "s10", "t3", "t4", "t5", "t6"]
SAVED = ["ra", "s0", "s1", "s2", "s3", "s4", "s5", "s6", "s7", "s8", "s9", "s10", "s11"]
FREGS = [f"f{i}" for i in range(32)]
# doubles mostly live in the lower half and singles in the upper, so that most
# operands are of the right format and a few are not NaN-boxed
DOUBLE_FREGS = FREGS[:16]
SINGLE_FREGS = FREGS[16:]
WRONG_FORMAT = 0.1

MASK64 = (1 << 64) - 1
MIN64 = -(1 << 63)
MAX64 = (1 << 63) - 1
MIN32 = -(1 << 31)
SPECIAL = [0, 1, -1, MAX64, MIN64, 0x80000000, 0xFFFFFFFF, MIN32]

RR = ["add", "sub", "sll", "slt", "sltu", "xor", "srl", "sra", "or", "and",
      "addw", "subw", "sllw", "srlw", "sraw"]
MUL = ["mul", "mulh", "mulhsu", "mulhu", "mulw"]
DIV = ["div", "divu", "rem", "remu", "divw", "divuw", "remw", "remuw"]
IMM = ["addi", "slti", "sltiu", "xori", "ori", "andi", "addiw"]
SHIFT = [("slli", 63), ("srli", 63), ("srai", 63), ("slliw", 31), ("srliw", 31), ("sraiw", 31)]
LOADS = [("lb", 1), ("lbu", 1), ("lh", 2), ("lhu", 2), ("lw", 4), ("lwu", 4), ("ld", 8)]
STORES = [("sb", 1), ("sh", 2), ("sw", 4), ("sd", 8)]
AMOS = ["amoswap", "amoadd", "amoxor", "amoand", "amoor", "amomin", "amomax", "amominu", "amomaxu"]
ORDERS = ["", ".aq", ".rl", ".aqrl"]
BRANCHES = ["beq", "bne", "blt", "bge", "bltu", "bgeu"]

# operand pairs for multiplies and divides, with other bits above the low word for the 32-bit forms
MUL_CORNERS = [(MIN64, MIN64), (MIN64, -1), (MAX64, MAX64), (MAX64, MIN64), (-1, -1), (0x80000000, 0x80000000),
               (0xFFFFFFFF, 0xFFFFFFFF), (MIN32, MIN32), (0x123456787FFFFFFF, 0x7FFFFFFF), (0, MIN64)]
DIV_ZERO = [(0, 0), (1, 0), (-1, 0), (MIN64, 0), (MAX64, 0), (0x5A5A5A5A80000000, 0xFFFFFFFF00000000)]
DIV_OVERFLOW_64 = [(MIN64, -1)]
DIV_OVERFLOW_32 = [(MIN32, -1), (0x7777777780000000, 0x12345678FFFFFFFF), (0x80000000, 0xFFFFFFFF)]
DIV_OTHER = [(MIN64, 1), (MIN64, MIN64), (MAX64, MIN64), (-7, 2), (7, -2), (MIN32, MIN32), (0, -1),
             (0x00000000FFFFFFFF, 0x0000000100000001)]

ROUNDING = ["rne", "rtz", "rdn", "rup", "rmm", "dyn"]
FORMATS = ["s", "d"]
INT_FORMATS = ["w", "wu", "l", "lu"]
# operations that round, by the group name that the coverage goals use
ROUNDED_BINARY = ["fadd", "fsub", "fmul", "fdiv"]
FMA = ["fmadd", "fmsub", "fnmsub", "fnmadd"]
ROUNDED_GROUPS = ROUNDED_BINARY + FMA + ["fsqrt", "f2i", "i2f", "f2f"]

DOUBLE_SPECIAL = [0x0, 0x8000000000000000, 0x7FF0000000000000, 0xFFF0000000000000, 0x7FF8000000000000,
                  0x7FF4000000000000, 0xFFF8000000000001, 0x1, 0x800FFFFFFFFFFFFF, 0x0010000000000000,
                  0x7FEFFFFFFFFFFFFF, 0x3FF0000000000000, 0xBFF0000000000000, 0x3FE0000000000000,
                  0x41E0000000000000, 0xC1E0000000000000, 0x41DFFFFFFFC00000, 0x41F0000000000000,
                  0x43E0000000000000, 0xC3E0000000000000, 0x43F0000000000000, 0x4004000000000000,
                  0xC004000000000000, 0x3FF8000000000000, 0x3FDFFFFFFFFFFFFF, 0xC3E0000000000001]
SINGLE_SPECIAL = [0x0, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0x7FA00000, 0xFFC00001, 0x1, 0x807FFFFF,
                  0x00800000, 0x7F7FFFFF, 0x3F800000, 0xBF800000, 0x3F000000, 0x4F000000, 0xCF000000,
                  0x4F800000, 0x5F000000, 0xDF000000, 0x5F800000, 0x40200000, 0xC0200000, 0x3FC00000,
                  0x3EFFFFFF, 0x4EFFFFFF]


def coverage_goals():
    goals = set()
    for fmt in FORMATS:
        for op in ROUNDED_BINARY + FMA + ["fsqrt", "fmin", "fmax", "feq", "flt", "fle", "fclass", "fsgnj",
                                          "fsgnjn", "fsgnjx"]:
            goals.add(f"{op}.{fmt}")
        for i in INT_FORMATS:
            goals.add(f"fcvt.{i}.{fmt}")
            goals.add(f"fcvt.{fmt}.{i}")
    goals |= {"fcvt.s.d", "fcvt.d.s", "fmv.x.w", "fmv.w.x", "fmv.x.d", "fmv.d.x", "flw", "fsw", "fld", "fsd"}
    goals |= {f"{group}/{rm}" for group in ROUNDED_GROUPS for rm in ROUNDING}
    goals |= {f"{op}/corner" for op in MUL}
    goals |= {f"{op}/{case}" for op in DIV for case in ("zero", "overflow")}
    goals |= {f"{op}.{w}" for op in AMOS for w in "wd"}
    goals |= {f"lrsc.{w}/{case}" for w in "wd" for case in ("pass", "no-reservation", "other-address")}
    return goals


class Stream:
    def __init__(self, rng, hart, length):
        self.rng = rng
        self.hart = hart
        self.length = length
        self.lines = []
        self.label = 0
        self.covered = collections.Counter()
        self.kinds = collections.Counter()

    def emit(self, text, *items):
        self.lines.append("  " + text)
        self.covered.update(items)

    def reg(self):
        return self.rng.choice(REGS)

    def reg_except(self, *avoid):
        r = self.reg()
        while r in avoid:
            r = self.reg()
        return r

    def freg(self, fmt):
        r = self.rng
        home = DOUBLE_FREGS if fmt == "d" else SINGLE_FREGS
        if r.random() < WRONG_FORMAT:
            return r.choice(FREGS)
        return r.choice(home)

    def value(self):
        if self.rng.random() < 0.3:
            return self.rng.choice(SPECIAL)
        return self.rng.getrandbits(64) - (1 << 63)

    def offset(self, size):
        return self.rng.randrange(0, DATA_BYTES // size) * size

    # FP operand values: specials, values near one (whose sums and products round),
    # integers and halves for conversions, and raw bits
    def fp_bits(self, fmt):
        r = self.rng
        kind = r.choices(["special", "unit", "integer", "raw"], [3, 5, 2, 1])[0]
        if fmt == "d":
            if kind == "special":
                return r.choice(DOUBLE_SPECIAL)
            if kind == "unit":
                return r.getrandbits(1) << 63 | (1023 + r.randrange(-6, 7)) << 52 | r.getrandbits(52)
            if kind == "integer":
                x = r.choice([r.randrange(-(1 << 40), 1 << 40), r.randrange(-64, 64) + 0.5,
                              float(r.randrange(-(1 << 33), 1 << 33)) * 0.25])
                return struct.unpack("<Q", struct.pack("<d", float(x)))[0]
            return r.getrandbits(64)
        if kind == "special":
            bits = r.choice(SINGLE_SPECIAL)
        elif kind == "unit":
            bits = r.getrandbits(1) << 31 | (127 + r.randrange(-6, 7)) << 23 | r.getrandbits(23)
        elif kind == "integer":
            x = r.choice([r.randrange(-(1 << 20), 1 << 20), r.randrange(-64, 64) + 0.5,
                          float(r.randrange(-(1 << 28), 1 << 28))])
            bits = struct.unpack("<I", struct.pack("<f", float(x)))[0]
        else:
            bits = r.getrandbits(32)
        return bits | 0xFFFFFFFF00000000

    def fp_value(self, fmt=None, dest=None):
        fmt = fmt or self.rng.choice(FORMATS)
        dest = dest or self.freg(fmt)
        tmp = self.reg()
        bits = self.fp_bits(fmt)
        if fmt == "s" and self.rng.random() < 0.5:
            self.emit(f"li {tmp}, {bits & 0xFFFFFFFF:#x}")
            self.emit(f"fmv.w.x {dest}, {tmp}", "fmv.w.x")
        else:
            self.emit(f"li {tmp}, {bits:#x}")
            self.emit(f"fmv.d.x {dest}, {tmp}", "fmv.d.x")

    def rounding(self):
        return self.rng.choice(ROUNDING)

    def rounded(self, op, fmt, rm=None):
        rm = rm or self.rounding()
        f = self.freg
        if op in ROUNDED_BINARY:
            self.emit(f"{op}.{fmt} {f(fmt)}, {f(fmt)}, {f(fmt)}, {rm}", f"{op}.{fmt}", f"{op}/{rm}")
        elif op in FMA:
            self.emit(f"{op}.{fmt} {f(fmt)}, {f(fmt)}, {f(fmt)}, {f(fmt)}, {rm}", f"{op}.{fmt}", f"{op}/{rm}")
        elif op == "fsqrt":
            self.emit(f"fsqrt.{fmt} {f(fmt)}, {f(fmt)}, {rm}", f"fsqrt.{fmt}", f"fsqrt/{rm}")
        elif op == "f2i":
            i = self.rng.choice(INT_FORMATS)
            self.emit(f"fcvt.{i}.{fmt} {self.reg()}, {f(fmt)}, {rm}", f"fcvt.{i}.{fmt}", f"f2i/{rm}")
        elif op == "i2f":
            i = self.rng.choice(INT_FORMATS)
            # int to double is exact from 32 bits and takes no rounding mode
            if fmt == "d" and i in ("w", "wu"):
                fmt = "s"
            self.emit(f"fcvt.{fmt}.{i} {f(fmt)}, {self.reg()}, {rm}", f"fcvt.{fmt}.{i}", f"i2f/{rm}")
        else:
            self.emit(f"fcvt.s.d {f('s')}, {f('d')}, {rm}", "fcvt.s.d", f"f2f/{rm}")

    def muldiv(self, op, case=None):
        r = self.rng
        rd, rs1, rs2 = self.reg(), self.reg(), self.reg()
        if op in MUL:
            if case or r.random() < 0.4:
                a, b = r.choice(MUL_CORNERS)
                if r.random() < 0.5:
                    a, b = b, a
                rs2 = self.reg_except(rs1)
                self.emit(f"li {rs1}, {a}")
                self.emit(f"li {rs2}, {b}")
                self.emit(f"{op} {rd}, {rs1}, {rs2}", op, f"{op}/corner")
            else:
                self.emit(f"{op} {rd}, {rs1}, {rs2}", op)
            return
        if case is None and r.random() < 0.5:
            case = r.choice(["zero", "overflow", "other"])
        if case is None:
            self.emit(f"{op} {rd}, {rs1}, {rs2}", op)
            return
        # the overflow pair of one width is only another corner for the other width
        own, other = (DIV_OVERFLOW_32, DIV_OVERFLOW_64) if op.endswith("w") else (DIV_OVERFLOW_64, DIV_OVERFLOW_32)
        a, b = r.choice({"zero": DIV_ZERO, "overflow": own, "other": DIV_OTHER + other}[case])
        rs2 = self.reg_except(rs1)
        self.emit(f"li {rs1}, {a}")
        self.emit(f"li {rs2}, {b}")
        self.emit(f"{op} {rd}, {rs1}, {rs2}", op, f"{op}/{case}")

    def amo(self, op=None, width=None):
        r = self.rng
        op = op or r.choice(AMOS)
        width = width or r.choice("wd")
        size = 4 if width == "w" else 8
        address = self.reg()
        self.emit(f"addi {address}, {BASE}, {self.offset(size)}")
        dest = "zero" if r.random() < 0.1 else self.reg_except(address)
        self.emit(f"{op}.{width}{r.choice(ORDERS)} {dest}, {self.reg()}, ({address})", f"{op}.{width}")

    def lrsc(self, case=None, width=None):
        r = self.rng
        width = width or r.choice("wd")
        case = case or r.choices(["pass", "no-reservation", "other-address"], [6, 1, 1])[0]
        size = 4 if width == "w" else 8
        address = self.reg()
        self.emit(f"addi {address}, {BASE}, {self.offset(size)}")
        loaded = self.reg_except(address)
        status = self.reg_except(address)
        order = r.choice(ORDERS)
        if case == "pass":
            self.emit(f"lr.{width}{order} {loaded}, ({address})")
            for _ in range(r.randrange(0, 3)):
                target = self.reg_except(address)
                self.emit(f"{r.choice(IMM)} {target}, {self.reg()}, {r.randrange(-2048, 2048)}")
            self.emit(f"sc.{width}{r.choice(ORDERS)} {status}, {self.reg()}, ({address})", f"lrsc.{width}/{case}")
        elif case == "no-reservation":
            # every earlier LR has met its SC, so no reservation is held here
            self.emit(f"sc.{width}{order} {status}, {self.reg()}, ({address})", f"lrsc.{width}/{case}")
        else:
            other = self.reg_except(address, loaded)
            first = int(self.lines[-1].rsplit(",", 1)[1])
            second = self.offset(size)
            while second == first:
                second = self.offset(size)
            self.emit(f"lr.{width}{order} {loaded}, ({address})")
            self.emit(f"addi {other}, {BASE}, {second}")
            status = self.reg_except(other)
            self.emit(f"sc.{width} {status}, {self.reg()}, ({other})", f"lrsc.{width}/{case}")

    def one(self):
        r = self.rng
        kind = r.choices(
            ["rr", "imm", "shift", "lui", "li", "load", "store", "branch", "fence",
             "mul", "div", "amo", "lrsc",
             "farith", "fma", "fsqrt", "fminmax", "fcmp", "fcvt", "fsgn", "fmv", "fvalue", "fmem", "frm",
             "fflags"],
            [10, 8, 4, 2, 2, 8, 8, 4, 1,
             5, 5, 6, 3,
             8, 4, 2, 2, 2, 6, 2, 2, 5, 3, 1, 1])[0]
        self.kinds[kind] += 1
        f = self.freg
        if kind == "rr":
            self.emit(f"{r.choice(RR)} {self.reg()}, {self.reg()}, {self.reg()}")
        elif kind == "imm":
            self.emit(f"{r.choice(IMM)} {self.reg()}, {self.reg()}, {r.randrange(-2048, 2048)}")
        elif kind == "shift":
            op, top = r.choice(SHIFT)
            self.emit(f"{op} {self.reg()}, {self.reg()}, {r.randrange(0, top + 1)}")
        elif kind == "lui":
            self.emit(f"lui {self.reg()}, {r.randrange(0, 1 << 20)}")
        elif kind == "li":
            if r.random() < 0.7:
                self.emit(f"li {self.reg()}, {r.choice(SPECIAL)}")
            else:
                self.emit(f"li {self.reg()}, {self.value()}")
        elif kind == "load":
            op, size = r.choice(LOADS)
            self.emit(f"{op} {self.reg()}, {self.offset(size)}({BASE})")
        elif kind == "store":
            op, size = r.choice(STORES)
            self.emit(f"{op} {self.reg()}, {self.offset(size)}({BASE})")
        elif kind == "branch":
            self.label += 1
            target = f".Lh{self.hart}_{self.label}"
            if r.random() < 0.2:
                self.emit(f"jal {self.reg()}, {target}")
            else:
                self.emit(f"{r.choice(BRANCHES)} {self.reg()}, {self.reg()}, {target}")
            for _ in range(r.randrange(1, 4)):
                self.emit(f"{r.choice(IMM)} {self.reg()}, {self.reg()}, {r.randrange(-2048, 2048)}")
            self.lines.append(f"{target}:")
        elif kind == "fence":
            self.emit("fence rw, rw")
        elif kind == "mul":
            self.muldiv(r.choice(MUL))
        elif kind == "div":
            self.muldiv(r.choice(DIV))
        elif kind == "amo":
            self.amo()
        elif kind == "lrsc":
            self.lrsc()
        elif kind == "farith":
            self.rounded(r.choice(ROUNDED_BINARY), r.choice(FORMATS))
        elif kind == "fma":
            self.rounded(r.choice(FMA), r.choice(FORMATS))
        elif kind == "fsqrt":
            self.rounded("fsqrt", r.choice(FORMATS))
        elif kind == "fminmax":
            fmt = r.choice(FORMATS)
            op = r.choice(["fmin", "fmax"])
            self.emit(f"{op}.{fmt} {f(fmt)}, {f(fmt)}, {f(fmt)}", f"{op}.{fmt}")
        elif kind == "fcmp":
            fmt = r.choice(FORMATS)
            op = r.choice(["feq", "flt", "fle"])
            self.emit(f"{op}.{fmt} {self.reg()}, {f(fmt)}, {f(fmt)}", f"{op}.{fmt}")
        elif kind == "fcvt":
            fmt = r.choice(FORMATS)
            choice = r.choice(["f2i", "i2f", "i2f-exact", "f2f", "f2f-exact"])
            if choice == "i2f-exact":
                i = r.choice(["w", "wu"])
                self.emit(f"fcvt.d.{i} {f('d')}, {self.reg()}", f"fcvt.d.{i}")
            elif choice == "f2f-exact":
                self.emit(f"fcvt.d.s {f('d')}, {f('s')}", "fcvt.d.s")
            else:
                self.rounded(choice, fmt)
        elif kind == "fsgn":
            fmt = r.choice(FORMATS)
            if r.random() < 0.25:
                self.emit(f"fclass.{fmt} {self.reg()}, {f(fmt)}", f"fclass.{fmt}")
            else:
                op = r.choice(["fsgnj", "fsgnjn", "fsgnjx"])
                self.emit(f"{op}.{fmt} {f(fmt)}, {f(fmt)}, {f(fmt)}", f"{op}.{fmt}")
        elif kind == "fmv":
            self.fmv(r.choice(["fmv.d.x", "fmv.x.d", "fmv.w.x", "fmv.x.w"]))
        elif kind == "fvalue":
            self.fp_value()
        elif kind == "fmem":
            op, fmt, size = r.choice([("fld", "d", 8), ("fsd", "d", 8), ("flw", "s", 4), ("fsw", "s", 4)])
            self.emit(f"{op} {f(fmt)}, {self.offset(size)}({BASE})", op)
        elif kind == "frm":
            # 5 to 7 would make every later dynamic-mode operation illegal
            self.emit(f"fsrmi {self.reg()}, {r.randrange(0, 5)}")
        else:
            if r.random() < 0.5:
                self.emit(f"frflags {self.reg()}")
            else:
                self.emit(f"fsflags {self.reg()}, {self.reg()}")

    def fmv(self, op):
        fmt = "d" if "d" in op else "s"
        if op.endswith(".x"):
            self.emit(f"{op} {self.freg(fmt)}, {self.reg()}", op)
        else:
            self.emit(f"{op} {self.reg()}, {self.freg(fmt)}", op)

    def goal(self, item):
        """Emit one instruction that covers a missing goal."""
        r = self.rng
        self.kinds["fill"] += 1
        name, _, case = item.partition("/")
        if case and name in ROUNDED_GROUPS:
            self.rounded(name, r.choice(FORMATS), rm=case)
        elif case and name in MUL + DIV:
            self.muldiv(name, case)
        elif name.startswith("lrsc."):
            self.lrsc(case, name[-1])
        elif name.split(".")[0] in AMOS:
            self.amo(*name.split("."))
        else:
            self.fp_goal(name)

    def fp_goal(self, name):
        f = self.freg
        op, _, fmt = name.rpartition(".")
        if name in ("flw", "fsw", "fld", "fsd"):
            fmt, size = ("s", 4) if name[-1] == "w" else ("d", 8)
            self.emit(f"{name} {f(fmt)}, {self.offset(size)}({BASE})", name)
        elif name.startswith("fmv."):
            self.fmv(name)
        elif name == "fcvt.d.s":
            self.emit(f"fcvt.d.s {f('d')}, {f('s')}", name)
        elif name in ("fcvt.d.w", "fcvt.d.wu"):
            self.emit(f"{name} {f('d')}, {self.reg()}", name)
        elif name == "fcvt.s.d":
            self.rounded("f2f", "d")
        elif name.startswith("fcvt."):
            _, a, b = name.split(".")
            if a in FORMATS:
                self.emit(f"{name} {f(a)}, {self.reg()}, {self.rounding()}", name)
            else:
                self.emit(f"{name} {self.reg()}, {f(b)}, {self.rounding()}", name)
        elif op in ROUNDED_BINARY:
            self.emit(f"{name} {f(fmt)}, {f(fmt)}, {f(fmt)}, {self.rounding()}", name)
        elif op in FMA:
            self.emit(f"{name} {f(fmt)}, {f(fmt)}, {f(fmt)}, {f(fmt)}, {self.rounding()}", name)
        elif op == "fsqrt":
            self.emit(f"{name} {f(fmt)}, {f(fmt)}, {self.rounding()}", name)
        elif op in ("feq", "flt", "fle", "fclass"):
            sources = f"{f(fmt)}" if op == "fclass" else f"{f(fmt)}, {f(fmt)}"
            self.emit(f"{name} {self.reg()}, {sources}", name)
        else:
            self.emit(f"{name} {f(fmt)}, {f(fmt)}, {f(fmt)}", name)

    def prologue(self):
        # integer registers start from the hart's seed in s10, FP registers from
        # the same values for the doubles and from constants for the singles
        previous = SEED
        for reg in REGS:
            if reg == SEED:
                continue
            self.emit(f"mul {reg}, {previous}, {SEED}")
            self.emit(f"xori {reg}, {reg}, {self.rng.randrange(-2048, 2048)}")
            previous = reg
        for i, freg in enumerate(DOUBLE_FREGS):
            if i % 4 == 3:
                self.fp_value("d", freg)
            else:
                self.emit(f"fmv.d.x {freg}, {REGS[i % len(REGS)]}")
        for freg in SINGLE_FREGS:
            self.fp_value("s", freg)
        self.emit("fsflags zero")
        self.emit(f"fsrmi zero, {self.rng.randrange(0, 5)}")
        # the constants above went through integer registers, so set those afresh
        for reg in REGS:
            if reg != SEED:
                self.emit(f"xor {reg}, {reg}, {SEED}")

    def epilogue(self):
        self.emit("frflags t0")
        self.emit("frrm t1")
        # signature: every register after the data part of the region
        for i, reg in enumerate(REGS):
            self.emit(f"sd {reg}, {DATA_BYTES + 8 * i}({BASE})")
        for i, freg in enumerate(FREGS):
            self.emit(f"fsd {freg}, {DATA_BYTES + 8 * (len(REGS) + i)}({BASE})")
        self.emit("fence rw, rw")
        self.emit("nop")


def generate(seed, harts, length, streams, report=None):
    rng = random.Random(seed)
    out = ["  .option norvc", "  .text", "  .globl alp_main", "alp_main:"]
    frame = 8 * len(SAVED)
    out.append(f"  addi sp, sp, -{frame}")
    out += [f"  sd {reg}, {8 * i}(sp)" for i, reg in enumerate(SAVED)]
    out += ["  slli t1, a0, 3", "  andi t0, a0, %d" % (streams - 1), "  slli t0, t0, 3",
            "  la t2, alp_stream_table", "  add t0, t2, t0", "  ld t0, 0(t0)",
            "  la s11, alp_stream_bases", "  add s11, s11, t1", "  ld s11, 0(s11)",
            "  la s10, alp_stream_seeds", "  add s10, s10, t1", "  ld s10, 0(s10)", "  jalr ra, 0(t0)",
            "  mv a0, s11", f"  li a1, {REGION_BYTES}", "  call alp_flush_range"]
    out += [f"  ld {reg}, {8 * i}(sp)" for i, reg in enumerate(SAVED)]
    out += [f"  addi sp, sp, {frame}", "  li a0, 0", "  ret", ""]

    bodies = []
    for stream in range(streams):
        s = Stream(rng, stream, length)
        s.prologue()
        for _ in range(length):
            s.one()
        bodies.append(s)

    # missing goals, spread over the streams
    covered = set()
    for s in bodies:
        covered |= set(s.covered)
    missing = sorted(coverage_goals() - covered)
    for i, item in enumerate(missing):
        bodies[i % streams].goal(item)
    covered = set()
    for s in bodies:
        covered |= set(s.covered)
    left = coverage_goals() - covered
    if left:
        raise SystemExit(f"seed {seed}: goals not covered: {sorted(left)}")

    out += ["  .balign 64", "  .globl alp_stream_begin", "alp_stream_begin:"]
    for stream, s in enumerate(bodies):
        s.epilogue()
        out.append(f"alp_stream_{stream}:")
        out += s.lines
        out.append("  ret")
    out += ["  .globl alp_stream_end", "alp_stream_end:", "  nop", ""]

    out += ["  .section .rodata", "  .balign 8", "alp_stream_table:"]
    out += [f"  .dword alp_stream_{s}" for s in range(streams)]
    out += ["alp_stream_seeds:"]
    out += [f"  .dword {rng.getrandbits(63) | 1}" for _ in range(harts)]
    out += ["alp_stream_bases:"]
    out += [f"  .dword alp_region_{h} + ({TAGS[h % len(TAGS)]} << {TAG_SHIFT})" for h in range(harts)]
    out += ["", "  .section .alp_regions, \"a\"", "  .balign 8"]
    for h in range(harts):
        out += [f"  .dword alp_region_{h} + ({TAGS[h % len(TAGS)]} << {TAG_SHIFT})", f"  .dword {REGION_BYTES}"]
    out += ["", "  .bss", "  .balign 64"]
    for h in range(harts):
        out += [f"alp_region_{h}:", f"  .zero {REGION_BYTES}"]

    if report:
        write_report(report, seed, bodies, missing)
    return "\n".join(out) + "\n"


def write_report(path, seed, bodies, filled):
    kinds = collections.Counter()
    items = collections.Counter()
    instructions = 0
    for s in bodies:
        kinds.update(s.kinds)
        items.update(s.covered)
        instructions += sum(1 for line in s.lines if line.startswith("  "))
    groups = {
        "FP through the FPU": ["farith", "fma", "fsqrt", "fminmax", "fcmp", "fcvt"],
        "FP in the thread": ["fsgn", "fmv", "fvalue", "fmem", "frm", "fflags"],
        "M": ["mul", "div"],
        "A": ["amo", "lrsc"],
    }
    random_items = sum(v for k, v in kinds.items() if k != "fill")
    with open(path, "w") as out:
        out.write(f"seed {seed}: {instructions} instructions in {len(bodies)} streams, "
                  f"{random_items} random items, {len(filled)} goals filled at the end\n")
        for name, members in groups.items():
            n = sum(kinds[k] for k in members)
            out.write(f"{name}: {n} items ({100.0 * n / max(random_items, 1):.1f}%)\n")
        for item in sorted(coverage_goals()):
            out.write(f"{item} {items[item]}\n")


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--seed", type=int, default=1)
    ap.add_argument("--harts", type=int, default=32)
    ap.add_argument("--length", type=int, default=LENGTH)
    ap.add_argument("--streams", type=int, default=STREAMS)
    ap.add_argument("--out", required=True)
    ap.add_argument("--report", help="write the instruction mix and the count of every coverage goal")
    args = ap.parse_args()
    text = generate(args.seed, args.harts, args.length, args.streams, args.report)
    with open(args.out, "w") as f:
        f.write(text)


if __name__ == "__main__":
    main()
