#!/usr/bin/env python3
"""Multiply sweep program for one thread, with expected values from Python integers."""

import random
import sys

MASK = (1 << 64) - 1
FORMS = ["mul", "mulh", "mulhsu", "mulhu", "mulw"]


def signed(x):
    return x - (1 << 64) if x >> 63 else x


def expected(form, a, b):
    if form == "mul":
        return (a * b) & MASK
    if form == "mulh":
        return ((signed(a) * signed(b)) >> 64) & MASK
    if form == "mulhsu":
        return ((signed(a) * b) >> 64) & MASK
    if form == "mulhu":
        return (a * b) >> 64
    word = (a * b) & 0xFFFFFFFF
    return (word - (1 << 32) if word >> 31 else word) & MASK


def ones(k):
    return (1 << k) - 1


def with_signs(x, y):
    for a in (x, -x & MASK):
        for b in (y, -y & MASK):
            yield a & MASK, b & MASK


def operand_pairs(rng):
    pairs = []
    # (2^k - 1)(2^j + 1) ends its carry chain at bit k + j, for every end of both halves
    for end in range(1, 128):
        for k in sorted({min(64, end), (end + 1) // 2, max(1, end - 64)}):
            j = end - k
            if 1 <= k <= 64 and 0 <= j <= 64:
                pairs += with_signs(ones(k), (1 << j) + 1)
    for k in range(65):
        pairs += with_signs(ones(k), 1)
        pairs += with_signs(ones(k), ones(k))
        pairs.append(((1 << k) & MASK, (1 << (63 - k % 64)) & MASK))
    # word forms with random upper halves
    for k in range(33):
        pairs.append((ones(k) | rng.getrandbits(32) << 32, (1 << (32 - k)) + 1 | rng.getrandbits(32) << 32))
    for _ in range(600):
        pairs.append((rng.getrandbits(64), rng.getrandbits(64)))
    return pairs


class Program:
    def __init__(self, seed):
        self.rng = random.Random(seed)
        self.lines = ['#include "isa_test.h"', "", "  TEST_BEGIN", "  li t0, 1 << 13", "  csrs mstatus, t0",
                      "  la t0, irq_handler", "  csrw mtvec, t0", "  li t0, 8", "  csrs mie, t0",
                      "  csrs mstatus, t0"]
        self.data = []

    def emit(self, *text):
        self.lines += ["  " + t for t in text]

    def table(self, pairs):
        self.data.append("table:")
        for a, b in pairs:
            row = [a, b] + [expected(form, a, b) for form in FORMS]
            self.data.append("  .dword " + ", ".join(f"{v:#x}" for v in row))
        self.data.append("table_end:")

    def sweep(self, label, between, first_check):
        """One pass over the table. A failing check reports eight times its row plus its form."""
        self.emit("la s0, table", "la s1, table_end", f"li gp, {first_check:#x}")
        self.lines.append(f"{label}:")
        self.emit("ld a0, 0(s0)", "ld a1, 8(s0)")
        for i, form in enumerate(FORMS):
            self.emit(f"{form} a{2 + i}, a0, a1")
            self.emit(*between[i])
        for i in range(len(FORMS)):
            self.emit(f"ld t0, {16 + 8 * i}(s0)", "addi gp, gp, 1", f"bne a{2 + i}, t0, fail")
        self.emit("addi gp, gp, 3", "addi s0, s0, 56", f"bltu s0, s1, {label}")

    def chains(self):
        """Dependent multiplies read the product register as it is written."""
        values = {"a0": 0x9E3779B97F4A7C15, "a1": 0xC2B2AE3D27D4EB4F}
        self.emit(f"li a0, {values['a0']:#x}", f"li a1, {values['a1']:#x}")
        regs = ["a2", "a3", "a4", "a5", "a6", "a7"]
        prev, other = "a0", "a1"
        for i in range(48):
            form = FORMS[i % len(FORMS)]
            rd = regs[i % len(regs)]
            self.emit(f"{form} {rd}, {prev}, {other}")
            values[rd] = expected(form, values[prev], values[other])
            if values[rd] in (0, MASK):
                self.emit(f"xori {rd}, {rd}, 0x5a5")
                values[rd] ^= 0x5A5
            prev, other = rd, prev
        for rd in regs:
            self.emit("addi gp, gp, 1")
            self.emit(f"li t0, {values[rd]:#x}", f"bne {rd}, t0, fail")

    def overwrites(self):
        """A product that came twice, or late, would overwrite the newer value."""
        a, b = 0xFFFFFFFF00000001, 0x8000000080000001
        self.emit(f"li a0, {a:#x}", f"li a1, {b:#x}", "la s2, table")
        for form in FORMS:
            self.emit(f"{form} a2, a0, a1", "addi a2, zero, 0x123", "addi gp, gp, 1", "li t0, 0x123",
                      "bne a2, t0, fail")
            self.emit(f"{form} a3, a0, a1", "mul a3, a1, a1", "addi gp, gp, 1",
                      f"li t0, {expected('mul', b, b):#x}", "bne a3, t0, fail")
            self.emit("ld a4, 0(s2)", f"{form} a4, a0, a1", "addi gp, gp, 1",
                      f"li t0, {expected(form, a, b):#x}", "bne a4, t0, fail")
            self.emit(f"{form} a5, a0, a1", "ld a5, 8(s2)", "ld t1, 8(s2)", "addi gp, gp, 1",
                      "bne a5, t1, fail")

    def late_answers(self):
        """Products beside load answers from the slow remote cluster, which take the same port."""
        slow = 0xC0000000 | (4 << 26) | (1 << 21) | 0x800
        self.emit(f"li s3, {slow:#x}", "li a0, 0x3", "li a1, 0x7")
        for lane in range(4):
            self.emit(f"sd a0, {8 * lane}(s3)")
        self.emit("fence")
        for burst in range(6):
            self.emit(*[f"ld s{4 + lane}, {8 * lane}(s3)" for lane in range(4)])
            self.emit(*[f"{FORMS[i % 5]} a{2 + i % 6}, a0, a1" for i in range(8 + 12 * burst)])
            self.emit(*[f"add s{4 + lane}, s{4 + lane}, a1" for lane in range(4)])
            for lane in range(4):
                self.emit("addi gp, gp, 1", "li t0, 0xa", f"bne s{4 + lane}, t0, fail")

    def text(self):
        out = self.lines + ["  j pass", "", "  .align 2", "irq_handler:", "  csrr t5, mcause",
                            "  bgez t5, irq_fail", "  csrr t5, mhartid", "  andi t5, t5, 31", "  li t4, 1",
                            "  sll t4, t4, t5", "  li t5, MSIP_CLEAR", "  sw t4, 0(t5)", "  fence", "  mret",
                            "irq_fail:", "  j default_trap", "", "  TEST_END", "", "  .data", "  .align 6"]
        return "\n".join(out + self.data) + "\n"


def main():
    seed = int(sys.argv[1]) if len(sys.argv) > 1 else 1
    p = Program(seed)
    pairs = operand_pairs(p.rng)
    p.table(pairs)
    idle = [[] for _ in FORMS]
    p.sweep("sweep_plain", idle, 0)
    # memory operations and FPU requests between the multiplies hold EX and MEM behind them
    busy = [["sd a2, -8(sp)"], ["fence"], ["fcvt.d.l f1, a0"], ["ld t1, 0(s0)", "fence"], ["fdiv.d f2, f1, f1"]]
    p.emit("la sp, stack_top")
    p.sweep("sweep_held", busy, 0x40000)
    p.chains()
    p.overwrites()
    p.late_answers()
    p.data += ["  .align 6", "  .space 64", "stack_top:"]
    sys.stdout.write(p.text())


if __name__ == "__main__":
    main()
