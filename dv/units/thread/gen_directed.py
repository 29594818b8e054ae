#!/usr/bin/env python3
"""Directed ALU and M-extension programs with expected values from Python arithmetic."""

import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from gen_random import ALU_I, ALU_R, DIVS, MASK, SHIFT_I, divide, sx32  # noqa: E402

CORNERS = [0, 1, MASK, 1 << 63, (1 << 63) - 1, 0xFFFFFFFF, 0x80000000, 0x7FFFFFFF]


class Program:
    def __init__(self, seed):
        self.rng = random.Random(seed)
        self.lines = ['#include "isa_test.h"', "", "  TEST_BEGIN"]

    def operand(self):
        kind = self.rng.randrange(6)
        if kind == 0:
            return self.rng.choice(CORNERS)
        if kind == 1:
            return self.rng.randrange(0, 100)
        if kind == 2:
            return -self.rng.randrange(1, 100) & MASK
        return self.rng.getrandbits(64)

    def check(self, op, a, b, expected):
        self.lines += [f"  li a0, {a:#x}", f"  li a1, {b:#x}", f"  {op} a2, a0, a1",
                       f"  CHECK a2, {expected & MASK:#x}"]

    def text(self):
        return "\n".join(self.lines + ["  j pass", "", "  TEST_END", ""])


def alu():
    p = Program(7)
    for op in [o for o in ALU_R if not o.startswith("mul")]:
        for _ in range(6):
            a, b = p.operand(), p.operand()
            p.check(op, a, b, ALU_R[op](a, b))
    for op, base in ALU_I.items():
        for _ in range(4):
            a, imm = p.operand(), p.rng.randrange(-2048, 2048)
            p.lines += [f"  li a0, {a:#x}", f"  {op} a2, a0, {imm}",
                        f"  CHECK a2, {ALU_R[base](a, imm & MASK) & MASK:#x}"]
    for op, (base, width) in SHIFT_I.items():
        for _ in range(4):
            a, sh = p.operand(), p.rng.randrange(width)
            p.lines += [f"  li a0, {a:#x}", f"  {op} a2, a0, {sh}",
                        f"  CHECK a2, {ALU_R[base](a, sh) & MASK:#x}"]
    for _ in range(4):
        a, imm = p.operand(), p.rng.randrange(-2048, 2048)
        p.lines += [f"  li a0, {a:#x}", f"  addiw a2, a0, {imm}", f"  CHECK a2, {sx32(a + imm):#x}"]
    # a chain through every forwarding distance
    p.lines += ["  li a0, 1", "  add a1, a0, a0", "  add a2, a1, a0", "  add a3, a2, a1",
                "  add a4, a3, a2", "  add a5, a4, a3", "  CHECK a5, 13"]
    p.lines += ["  lui a0, 0x12345", "  CHECK a0, 0x12345000", "  lui a0, 0x80000",
                "  CHECK a0, 0xffffffff80000000"]
    p.lines += ["1:", "  auipc a0, 0x10", "  la a1, 1b", "  sub a0, a0, a1", "  CHECK a0, 0x10000"]
    p.lines += ["  add x0, a1, a1", "  CHECK x0, 0"]
    return p.text()


def muldiv():
    p = Program(7)
    for op in [o for o in ALU_R if o.startswith("mul")]:
        for _ in range(8):
            a, b = p.operand(), p.operand()
            p.check(op, a, b, ALU_R[op](a, b))
    # multiplier results used at once
    p.lines += ["  li a0, 3", "  li a1, 5", "  mul a2, a0, a1", "  mul a3, a2, a2",
                "  add a4, a3, a2", "  CHECK a4, 240"]
    for op in DIVS:
        cases = [(p.operand(), p.operand()) for _ in range(5)]
        cases += [(p.rng.getrandbits(64), 0), (1 << 63, MASK), (0x80000000, MASK),
                  (p.rng.getrandbits(64), p.rng.randrange(1, 50))]
        for a, b in cases:
            p.check(op, a, b, divide(op, a, b))
    # several divides in flight, then their results in order
    p.lines += ["  li a0, 100", "  li a1, 7", "  div s0, a0, a1", "  rem s1, a0, a1",
                "  divu s2, a0, a0", "  remu s3, a1, a0", "  add s4, s0, s1", "  CHECK s4, 16",
                "  CHECK s2, 1", "  CHECK s3, 7"]
    # a later write to a divide destination
    p.lines += ["  li a0, 81", "  li a1, 9", "  div a2, a0, a1", "  li a2, 5", "  CHECK a2, 5",
                "  div a3, a0, a1", "  addi a3, a3, 1", "  CHECK a3, 10"]
    return p.text()


if __name__ == "__main__":
    sys.stdout.write({"alu": alu, "muldiv": muldiv}[sys.argv[1]]())
