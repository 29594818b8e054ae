#!/usr/bin/env python3
"""Random per-hart instruction streams for the cluster and the instruction-set reference.

Each stream is straight-line code with short forward branches. Hart h runs
stream h % STREAMS from its own seed, over a data region that it alone touches,
so the program is free of data races and the image stays small enough for a
quick boot load. The region is reached through a placement tag chosen per hart.
At the end the hart stores its registers into the region, which the final
memory comparison reads.
"""
import argparse
import random

REGION_BYTES = 1024
DATA_BYTES = 512
TAGS = [0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15]
TAG_SHIFT = 21

# s11 holds the region base and s10 the seed; sp, gp, tp and ra belong to the runtime
BASE = "s11"
SEED = "s10"
STREAMS = 8
REGS = ["t0", "t1", "t2", "s0", "s1", "a0", "a1", "a2", "a3", "a4", "a5", "a6", "a7",
        "s2", "s3", "s4", "s5", "s6", "s7", "s8", "s9", "s10", "t3", "t4", "t5", "t6"]
SAVED = ["ra", "s0", "s1", "s2", "s3", "s4", "s5", "s6", "s7", "s8", "s9", "s10", "s11"]
FREGS = [f"f{i}" for i in range(32)]

SPECIAL = [0, 1, -1, 0x7FFFFFFFFFFFFFFF, -0x8000000000000000, 0x80000000, 0xFFFFFFFF, -0x80000000]

RR = ["add", "sub", "sll", "slt", "sltu", "xor", "srl", "sra", "or", "and",
      "addw", "subw", "sllw", "srlw", "sraw"]
MUL = ["mul", "mulh", "mulhsu", "mulhu", "mulw"]
DIV = ["div", "divu", "rem", "remu", "divw", "divuw", "remw", "remuw"]
IMM = ["addi", "slti", "sltiu", "xori", "ori", "andi", "addiw"]
SHIFT = [("slli", 63), ("srli", 63), ("srai", 63), ("slliw", 31), ("srliw", 31), ("sraiw", 31)]
LOADS = [("lb", 1), ("lbu", 1), ("lh", 2), ("lhu", 2), ("lw", 4), ("lwu", 4), ("ld", 8)]
STORES = [("sb", 1), ("sh", 2), ("sw", 4), ("sd", 8)]
AMOS = ["amoswap", "amoadd", "amoxor", "amoand", "amoor", "amomin", "amomax", "amominu", "amomaxu"]
BRANCHES = ["beq", "bne", "blt", "bge", "bltu", "bgeu"]
FBIN = ["fadd.d", "fsub.d", "fmul.d", "fmin.d", "fmax.d", "fsgnj.d", "fsgnjn.d", "fsgnjx.d",
        "fadd.s", "fmul.s"]
FCMP = ["feq.d", "flt.d", "fle.d"]
FMA = ["fmadd.d", "fmsub.d", "fnmsub.d", "fnmadd.d"]


class Stream:
    def __init__(self, rng, hart, length):
        self.rng = rng
        self.hart = hart
        self.length = length
        self.lines = []
        self.label = 0

    def emit(self, text):
        self.lines.append("  " + text)

    def reg(self):
        return self.rng.choice(REGS)

    def freg(self):
        return self.rng.choice(FREGS)

    def value(self):
        if self.rng.random() < 0.3:
            return self.rng.choice(SPECIAL)
        return self.rng.getrandbits(64) - (1 << 63)

    def offset(self, size):
        return self.rng.randrange(0, DATA_BYTES // size) * size

    def one(self):
        r = self.rng
        kind = r.choices(
            ["rr", "mul", "div", "imm", "shift", "lui", "li", "load", "store", "amo", "lrsc",
             "branch", "fmv", "fbin", "fcmp", "fma", "fdiv", "fcvt", "fmem", "fence"],
            [14, 5, 3, 10, 5, 2, 3, 10, 10, 4, 2, 5, 3, 4, 2, 2, 1, 2, 3, 1])[0]
        if kind == "rr":
            self.emit(f"{r.choice(RR)} {self.reg()}, {self.reg()}, {self.reg()}")
        elif kind == "mul":
            self.emit(f"{r.choice(MUL)} {self.reg()}, {self.reg()}, {self.reg()}")
        elif kind == "div":
            self.emit(f"{r.choice(DIV)} {self.reg()}, {self.reg()}, {self.reg()}")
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
        elif kind == "amo":
            width = r.choice([4, 8])
            address = self.reg()
            self.emit(f"addi {address}, {BASE}, {self.offset(width)}")
            suffix = ".w" if width == 4 else ".d"
            order = r.choice(["", ".aq", ".rl", ".aqrl"])
            dest = self.reg()
            source = self.reg()
            while dest == address:
                dest = self.reg()
            self.emit(f"{r.choice(AMOS)}{suffix}{order} {dest}, {source}, ({address})")
        elif kind == "lrsc":
            width = r.choice([4, 8])
            suffix = ".w" if width == 4 else ".d"
            address = self.reg()
            self.emit(f"addi {address}, {BASE}, {self.offset(width)}")
            loaded = self.reg()
            while loaded == address:
                loaded = self.reg()
            status = self.reg()
            while status == address:
                status = self.reg()
            self.emit(f"lr{suffix} {loaded}, ({address})")
            self.emit(f"sc{suffix} {status}, {self.reg()}, ({address})")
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
        elif kind == "fmv":
            if r.random() < 0.5:
                self.emit(f"fmv.d.x {self.freg()}, {self.reg()}")
            else:
                self.emit(f"fmv.x.d {self.reg()}, {self.freg()}")
        elif kind == "fbin":
            self.emit(f"{r.choice(FBIN)} {self.freg()}, {self.freg()}, {self.freg()}")
        elif kind == "fcmp":
            self.emit(f"{r.choice(FCMP)} {self.reg()}, {self.freg()}, {self.freg()}")
        elif kind == "fma":
            self.emit(f"{r.choice(FMA)} {self.freg()}, {self.freg()}, {self.freg()}, {self.freg()}")
        elif kind == "fdiv":
            if r.random() < 0.5:
                self.emit(f"fdiv.d {self.freg()}, {self.freg()}, {self.freg()}")
            else:
                self.emit(f"fsqrt.d {self.freg()}, {self.freg()}")
        elif kind == "fcvt":
            choice = r.randrange(4)
            if choice == 0:
                self.emit(f"fcvt.d.l {self.freg()}, {self.reg()}")
            elif choice == 1:
                self.emit(f"fcvt.l.d {self.reg()}, {self.freg()}, rtz")
            elif choice == 2:
                self.emit(f"fcvt.w.d {self.reg()}, {self.freg()}, rne")
            else:
                self.emit(f"fclass.d {self.reg()}, {self.freg()}")
        elif kind == "fmem":
            if r.random() < 0.5:
                self.emit(f"fld {self.freg()}, {self.offset(8)}({BASE})")
            else:
                self.emit(f"fsd {self.freg()}, {self.offset(8)}({BASE})")
        else:
            self.emit("fence rw, rw")

    def body(self):
        # registers start from the hart's seed in s10
        previous = SEED
        for reg in REGS:
            if reg == SEED:
                continue
            self.emit(f"mul {reg}, {previous}, {SEED}")
            self.emit(f"xori {reg}, {reg}, {self.rng.randrange(-2048, 2048)}")
            previous = reg
        for i, freg in enumerate(FREGS):
            self.emit(f"fmv.d.x {freg}, {REGS[i % len(REGS)]}")
        for _ in range(self.length):
            self.one()
        self.emit("frflags t0")
        # signature: every register after the data part of the region
        for i, reg in enumerate(REGS):
            self.emit(f"sd {reg}, {DATA_BYTES + 8 * i}({BASE})")
        for i, freg in enumerate(FREGS):
            self.emit(f"fsd {freg}, {DATA_BYTES + 8 * (len(REGS) + i)}({BASE})")
        self.emit("fence rw, rw")
        self.emit("nop")


def generate(seed, harts, length, streams):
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

    out += ["  .balign 64", "  .globl alp_stream_begin", "alp_stream_begin:"]
    for stream in range(streams):
        s = Stream(rng, stream, length)
        s.body()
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
    return "\n".join(out) + "\n"


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--seed", type=int, default=1)
    ap.add_argument("--harts", type=int, default=32)
    ap.add_argument("--length", type=int, default=120)
    ap.add_argument("--streams", type=int, default=STREAMS)
    ap.add_argument("--out", required=True)
    args = ap.parse_args()
    with open(args.out, "w") as f:
        f.write(generate(args.seed, args.harts, args.length, args.streams))


if __name__ == "__main__":
    main()
