#!/usr/bin/env python3
"""Holds the pc sequences that the harness rebuilt from the trace against QEMU's.

QEMU runs the ELF as the instruction-set comparison runs it and logs every instruction
in the random streams. Per hart, the rebuilt pcs in that range must equal QEMU's, and
the trace must have left the range, so that the stream was traced to its end.
"""
import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import alp_qemu_compare as qemu  # noqa: E402


def rebuilt(path):
    """The pcs of a thread's trace, and whether its one stretch began with a SYNC at start."""
    pcs = []
    stretches = []
    for line in open(path):
        parts = line.split()
        if parts[0] == "S":
            stretches.append((int(parts[1]), int(parts[2], 16)))
        elif parts[0] == "R":
            pcs.append(int(parts[1], 16))
    return pcs, stretches


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--elf", required=True)
    ap.add_argument("--sym", required=True)
    ap.add_argument("--work", required=True)
    ap.add_argument("--pcs", required=True, help="directory of the harness's trace<NN>.log files")
    ap.add_argument("--name", required=True)
    ap.add_argument("--harts", type=int, default=32)
    ap.add_argument("--qemu", default="qemu-system-riscv64")
    ap.add_argument("--timeout", type=int, default=600)
    args = ap.parse_args()
    os.makedirs(args.work, exist_ok=True)

    sym = qemu.symbols(args.sym)
    begin, end = sym["alp_stream_begin"], sym["alp_stream_end"]
    rc, log, _ = qemu.run_qemu(args, begin, end)
    problems = []
    if rc != 0:
        problems.append(f"reference run ended with {rc}")
    states = qemu.parse_qemu(log) if os.path.exists(log) else {}
    compared = 0
    for hart in range(args.harts):
        path = os.path.join(args.pcs, f"trace{hart:02d}.log")
        if not os.path.exists(path):
            problems.append(f"hart {hart}: no trace")
            continue
        pcs, stretches = rebuilt(path)
        if len(stretches) != 1 or stretches[0][0] != 1:
            problems.append(f"hart {hart}: {len(stretches)} stretches, expected one from a SYNC at start")
            continue
        mine = [pc for pc in pcs if begin <= pc < end]
        ref = [pc for pc, _ in states.get(hart, [])]
        last = max((i for i, pc in enumerate(pcs) if begin <= pc < end), default=-1)
        if last < 0 or last + 1 == len(pcs):
            problems.append(f"hart {hart}: the trace ends inside the stream, after {len(mine)} of its pcs")
            continue
        if mine != ref:
            n = next((i for i, (a, b) in enumerate(zip(mine, ref)) if a != b), min(len(mine), len(ref)))
            a = f"{mine[n]:#x}" if n < len(mine) else "end"
            b = f"{ref[n]:#x}" if n < len(ref) else "end"
            problems.append(f"hart {hart}: pc {n} differs: trace {a}, reference {b} "
                            f"({len(mine)} and {len(ref)} instructions)")
            continue
        compared += len(mine)
    for p in problems[:40]:
        print(f"MISMATCH {p}")
    verdict = "PASS" if not problems else "FAIL"
    print(f"{verdict} {args.name}: {args.harts} harts, {compared} traced instructions equal to the reference, "
          f"{len(problems)} mismatches")
    return 0 if not problems else 1


if __name__ == "__main__":
    sys.exit(main())
