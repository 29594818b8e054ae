#!/usr/bin/env python3
"""Trace records made from the harness's commit logs by the rules of the interface chapter.

The records feed the trace decoder without a trace unit, so that the decoder is tested on
its own: the pcs that it rebuilds must be those of the commit logs. Every thread is taken
as traced from its first retirement, with one CLOSE after its last, and no buffer limit.
With --check the script compares the decoder's pc files with the commit logs instead.
"""
import argparse
import glob
import os
import re
import sys

KINDS = {"BRANCH": 0, "TRAP": 1, "HANDLER": 2, "MRET": 3, "SYNC": 4, "SEQ": 5, "CLOSE": 6, "TIME": 7}
ECALL, EBREAK, MRET = 0x00000073, 0x00100073, 0x30200073
SEQ_COUNT = 4096
DELTA_LIMIT = 1 << 13


def commits(path):
    """(cycle, trapped, pc, insn) of every instruction that left WB."""
    out = []
    for line in open(path):
        parts = line.split()
        if len(parts) == 4 and parts[1] in ("R", "T"):
            out.append((int(parts[0]), parts[1] == "T", int(parts[2], 16), int(parts[3], 16)))
    return out


def record(thread, kind, count, delta, pc):
    return (thread << 59) | (KINDS[kind] << 56) | ((count & 0x1FFF) << 43) | ((delta & 0x1FFF) << 30) | \
        ((pc >> 2) & 0x3FFFFFFF)


def jal_offset(insn):
    imm = ((insn >> 31) & 1) << 20 | ((insn >> 12) & 0xFF) << 12 | ((insn >> 20) & 1) << 11 | \
        ((insn >> 21) & 0x3FF) << 1
    return imm - (1 << 21) if imm & (1 << 20) else imm


def encode(thread, items):
    """Records of one thread as (cycle, value)."""
    out = []
    last = [items[0][0]]

    def emit(cycle, kind, count, pc):
        delta = cycle - last[0]
        if delta >= DELTA_LIMIT:
            out.append((cycle, record(thread, "TIME", 0, 0, delta << 2)))
            delta = 0
        out.append((cycle, record(thread, kind, count, delta, pc)))
        last[0] = cycle

    emit(items[0][0], "SYNC", 1, items[0][2])
    count = 0
    for i, (cycle, trapped, pc, insn) in enumerate(items):
        following = items[i + 1][2] if i + 1 < len(items) else None
        # a JAL that retires last, behind the WFI that a stop wakes, still jumps
        if following is None and not trapped and insn & 0x7F == 0x6F:
            following = pc + jal_offset(insn)
        if trapped:
            emit(cycle, "TRAP", count, pc)
            cause = 11 if insn == ECALL else 3 if insn == EBREAK else 0
            emit(cycle, "HANDLER", cause, following if following is not None else pc)
            count = 0
            continue
        count += 1
        opcode = insn & 0x7F
        transfer = following is not None and following != pc + 4 and opcode in (0x63, 0x6F, 0x67)
        if insn == MRET and following is not None:
            emit(cycle, "MRET", count, following)
            count = 0
        elif transfer or (opcode in (0x6F, 0x67) and following is not None):
            emit(cycle, "BRANCH", count, following)
            count = 0
        elif count == SEQ_COUNT:
            emit(cycle, "SEQ", count, pc + 4)
            count = 0
    end = items[-1]
    after = end[2] + jal_offset(end[3]) if end[3] & 0x7F == 0x6F else end[2] + 4
    emit(end[0] + 1, "CLOSE", count, after)
    return out


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--logs", required=True, help="directory of the commit logs hart<NN>.log")
    ap.add_argument("--out", help="records file to write, one hexadecimal record a line")
    ap.add_argument("--check", help="directory of the decoder's trace<NN>.log files to compare")
    args = ap.parse_args()
    logs = sorted(glob.glob(os.path.join(args.logs, "hart*.log")))
    if args.out:
        records = []
        for path in logs:
            thread = int(re.search(r"hart(\d+)", path).group(1))
            items = commits(path)
            if items:
                records += encode(thread, items)
        records.sort(key=lambda r: r[0])
        with open(args.out, "w") as f:
            for _, value in records:
                f.write(f"{value:016x}\n")
        print(f"trace encode: {len(records)} records of {len(logs)} threads")
        return 0
    problems = []
    total = 0
    for path in logs:
        thread = int(re.search(r"hart(\d+)", path).group(1))
        want = [pc for _, trapped, pc, _ in commits(path) if not trapped]
        mine_path = os.path.join(args.check, f"trace{thread:02d}.log")
        if not os.path.exists(mine_path):
            problems.append(f"thread {thread}: no rebuilt pcs")
            continue
        got = [int(line.split()[1], 16) for line in open(mine_path) if line.startswith("R ")]
        if got != want:
            n = next((i for i, (a, b) in enumerate(zip(got, want)) if a != b), min(len(got), len(want)))
            problems.append(f"thread {thread}: pc {n} differs ({len(got)} rebuilt, {len(want)} retired)")
        total += len(want)
    for p in problems[:20]:
        print(f"MISMATCH {p}")
    print(f"{'PASS' if not problems else 'FAIL'} top-trace_decode: {len(logs)} threads, {total} retired pcs, "
          f"{len(problems)} mismatches")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
