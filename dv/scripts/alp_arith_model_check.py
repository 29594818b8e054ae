#!/usr/bin/env python3
"""Hold the integer models of the arithmetic program against SoftFloat and Python integers.

The header is compiled for the host as a shared library. Every FADD, FSUB and fused vector of
the given files is recomputed by the model, and the multiply model is compared with Python's
integers on carry sweeps and random operands.
"""

import argparse
import ctypes
import pathlib
import random
import subprocess
import sys

MASK = (1 << 64) - 1
# fop_e codes of the vector files and the model's operation codes
FP_OPS = {0: 0, 1: 1, 3: 2, 4: 3, 5: 4, 6: 5}


def build(header, work):
    library = work / "arith_model.so"
    subprocess.run(["gcc", "-O2", "-shared", "-fPIC", "-DREF=", "-x", "c", str(header), "-o", str(library)],
                   check=True)
    model = ctypes.CDLL(str(library))
    model.ref_fp.restype = ctypes.c_uint64
    model.ref_fp.argtypes = [ctypes.c_int, ctypes.c_int, ctypes.c_uint64, ctypes.c_uint64, ctypes.c_uint64,
                             ctypes.c_int, ctypes.POINTER(ctypes.c_uint)]
    model.ref_mul.restype = ctypes.c_uint64
    model.ref_mul.argtypes = [ctypes.c_uint, ctypes.c_uint64, ctypes.c_uint64]
    return model


def signed(x):
    return x - (1 << 64) if x >> 63 else x


def product(form, a, b):
    if form == 0:
        return (a * b) & MASK
    if form == 1:
        return ((signed(a) * signed(b)) >> 64) & MASK
    if form == 2:
        return ((signed(a) * b) >> 64) & MASK
    if form == 3:
        return (a * b) >> 64
    word = (a * b) & 0xFFFFFFFF
    return (word - (1 << 32) if word >> 31 else word) & MASK


def check_fp(model, paths):
    flags = ctypes.c_uint()
    checked = failed = 0
    for path in paths:
        with open(path, encoding="ascii") as vectors:
            for line in vectors:
                fields = [int(x, 16) for x in line.split()]
                op, dbl, rm, _, a, b, c, result, expected_flags = fields
                if op not in FP_OPS:
                    continue
                got = model.ref_fp(dbl, FP_OPS[op], a, b, c, rm, ctypes.byref(flags))
                checked += 1
                if got != result or flags.value != expected_flags:
                    failed += 1
                    if failed <= 10:
                        print(f"FAIL model op {op} dbl {dbl} rm {rm} a {a:016x} b {b:016x} c {c:016x}: "
                              f"{got:016x}/{flags.value:02x}, SoftFloat {result:016x}/{expected_flags:02x}")
    return checked, failed


def check_mul(model, count):
    rng = random.Random(5)
    pairs = []
    for k in range(65):
        for j in range(65):
            for x, y in (((1 << k) - 1, ((1 << j) + 1) & MASK), ((1 << k) - 1, (1 << j) - 1)):
                pairs += [(x, y), (-x & MASK, y), (x, -y & MASK), (-x & MASK, -y & MASK)]
    pairs += [(rng.getrandbits(64), rng.getrandbits(64)) for _ in range(count)]
    failed = 0
    for a, b in pairs:
        for form in range(5):
            got, want = model.ref_mul(form, a, b), product(form, a, b)
            if got != want:
                failed += 1
                if failed <= 10:
                    print(f"FAIL model form {form} a {a:016x} b {b:016x}: {got:016x}, expected {want:016x}")
    return 5 * len(pairs), failed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--header", type=pathlib.Path, required=True)
    parser.add_argument("--work", type=pathlib.Path, required=True)
    parser.add_argument("--random-products", type=int, default=20000)
    parser.add_argument("vectors", nargs="+")
    args = parser.parse_args()
    args.work.mkdir(parents=True, exist_ok=True)
    model = build(args.header, args.work)
    fp_checked, fp_failed = check_fp(model, args.vectors)
    mul_checked, mul_failed = check_mul(model, args.random_products)
    print(f"model check: {fp_checked} FP results against SoftFloat, {fp_failed} wrong; "
          f"{mul_checked} products against Python integers, {mul_failed} wrong")
    ok = fp_failed == 0 and mul_failed == 0 and fp_checked > 0
    print(("PASS" if ok else "FAIL") + ": arith model")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
