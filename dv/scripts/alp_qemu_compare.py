#!/usr/bin/env python3
"""Instruction-set comparison of a cluster run against QEMU.

QEMU's virt machine runs the same ELF with one hart per thread, one instruction
per translation block, logging the register state before every instruction of
the compared range. Per hart, the retired PC sequence and, per register, the
sequence of values written in that range must match the cluster's commit logs.
The final contents of the program's result regions must match word for word.
"""
import argparse
import os
import re
import struct
import subprocess
import sys

REGS_H = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "sw", "alp_regs.h")


def header_value(name):
    """A plain value of the register header that software is given."""
    with open(REGS_H) as f:
        m = re.search(r"^#define %s\s+(0x[0-9A-Fa-f]+|\d+)\s*$" % name, f.read(), re.M)
    if not m:
        sys.exit("%s: no plain value for %s" % (REGS_H, name))
    return int(m.group(1), 0)


OFFSET_MASK = header_value("ALP_OFFSET_MASK")
TRACE = re.compile(r"^Trace (\d+): \S+ \[[0-9a-f]+/([0-9a-f]+)/")
REGISTER = re.compile(r"\b([xf])(\d+)/\S+\s+([0-9a-f]{16})")


def symbols(path):
    table = {}
    for line in open(path):
        parts = line.split()
        if len(parts) == 3:
            table[parts[2]] = int(parts[0], 16)
    return table


def regions(elf, objcopy, work):
    raw = os.path.join(work, "regions.bin")
    subprocess.run([objcopy, "-O", "binary", "--only-section=.alp_regions", elf, raw], check=True)
    data = open(raw, "rb").read()
    return [struct.unpack_from("<QQ", data, i) for i in range(0, len(data) - 15, 16)]


def run_qemu(args, begin, end):
    log = os.path.join(args.work, "qemu.log")
    uart = os.path.join(args.work, "qemu_uart.txt")
    cmd = [args.qemu, "-machine", "virt", "-smp", "32", "-m", "128M", "-bios", "none", "-nographic",
           "-monitor", "none", "-serial", f"file:{uart}", "-device", f"loader,file={args.elf}",
           "-accel", "tcg,thread=single,one-insn-per-tb=on", "-d", "exec,cpu,fpu,nochain",
           "-dfilter", f"{begin:#x}..{end - 1:#x}", "-D", log]
    try:
        rc = subprocess.run(cmd, timeout=args.timeout).returncode
    except subprocess.TimeoutExpired:
        rc = "a timeout"
    return rc, log, uart


def parse_qemu(path):
    """Per hart: list of (pc, {register: value}) states before each instruction.

    A block that is entered but left at once for an exit request is logged again
    when it runs, so a state equal to the one before it is dropped. The compared
    streams have no backward branches, so a real instruction never repeats one.
    """
    harts = {}
    state = None
    for line in open(path, errors="replace"):
        m = TRACE.match(line)
        if m:
            state = (int(m.group(2), 16), {})
            harts.setdefault(int(m.group(1)), []).append(state)
            continue
        if state is not None:
            for kind, num, value in REGISTER.findall(line):
                state[1][f"{kind}{num}"] = int(value, 16)
    for hart, states in harts.items():
        kept = []
        for st in states:
            if not (kept and kept[-1] == st):
                kept.append(st)
        harts[hart] = kept
    return harts


def qemu_effects(states):
    pcs = [pc for pc, _ in states]
    written = {}
    for (pc, before), (_, after) in zip(states, states[1:]):
        for reg, value in after.items():
            if reg != "x0" and before.get(reg) != value:
                written.setdefault(reg, []).append(value)
    initial = states[0][1] if states else {}
    return pcs, written, initial


def parse_rtl(path, begin, end):
    """In-range PCs and, per register, values in the producers' program order."""
    pcs = []
    writes = []
    pending = {}
    current = None
    index = 0
    for line in open(path):
        parts = line.split()
        if len(parts) < 3:
            continue
        kind = parts[1]
        if kind in ("R", "T"):
            pc = int(parts[2], 16)
            current = (index, begin <= pc < end)
            index += 1
            if current[1]:
                pcs.append(pc if kind == "R" else ("trap", pc))
        elif kind == "L":
            pending.setdefault(parts[2], []).append(current)
        elif kind in ("W0", "W1"):
            reg, value = parts[2], int(parts[3], 16)
            producer = current if kind == "W0" else (pending.get(reg) or [None]).pop(0)
            if producer and producer[1] and reg != "x0":
                writes.append((producer[0], reg, value))
    written = {}
    for _, reg, value in sorted(writes, key=lambda w: w[0]):
        written.setdefault(reg, []).append(value)
    return pcs, written


def collapse(values, initial):
    out = []
    last = initial
    for v in values:
        if v != last:
            out.append(v)
        last = v
    return out


def compare_hart(hart, rtl_log, qemu_states, begin, end, problems):
    if not os.path.exists(rtl_log):
        problems.append(f"hart {hart}: no commit log")
        return
    rtl_pcs, rtl_written = parse_rtl(rtl_log, begin, end)
    q_pcs, q_written, initial = qemu_effects(qemu_states)
    if rtl_pcs != q_pcs:
        n = next((i for i, (a, b) in enumerate(zip(rtl_pcs, q_pcs)) if a != b), min(len(rtl_pcs), len(q_pcs)))
        def show(seq):
            if n >= len(seq):
                return "end"
            item = seq[n]
            return f"trap at {item[1]:#x}" if isinstance(item, tuple) else f"{item:#x}"

        a, b = show(rtl_pcs), show(q_pcs)
        problems.append(f"hart {hart}: PC sequence differs at instruction {n}: cluster {a}, reference {b} "
                        f"({len(rtl_pcs)} and {len(q_pcs)} instructions)")
        return
    for reg in sorted(set(rtl_written) | set(q_written)):
        mine = collapse(rtl_written.get(reg, []), initial.get(reg))
        ref = q_written.get(reg, [])
        if mine != ref:
            n = next((i for i, (a, b) in enumerate(zip(mine, ref)) if a != b), min(len(mine), len(ref)))
            a = f"{mine[n]:#x}" if n < len(mine) else "none"
            b = f"{ref[n]:#x}" if n < len(ref) else "none"
            problems.append(f"hart {hart}: {reg} write {n} differs: cluster {a}, reference {b}")


def compare_memory(rtl_dump, uart, problems):
    ref = {}
    for line in open(uart, errors="replace") if os.path.exists(uart) else []:
        parts = line.split()
        if len(parts) == 2 and all(re.fullmatch(r"[0-9a-f]{8}", p) for p in parts):
            ref[int(parts[0], 16) & OFFSET_MASK] = int(parts[1], 16)
    mine = {}
    for line in open(rtl_dump):
        parts = line.split()
        if len(parts) == 2:
            mine[int(parts[0], 16)] = int(parts[1], 16)
    if not ref:
        problems.append("reference printed no memory")
    bad = [o for o in sorted(ref) if mine.get(o) != ref[o]]
    for o in bad[:10]:
        problems.append(f"memory at offset {o:#x}: cluster {mine.get(o, 'missing')}, reference {ref[o]:#x}")
    if len(bad) > 10:
        problems.append(f"memory: {len(bad) - 10} more words differ")
    return len(ref), len(bad)


def check_reference(args):
    """Runs the program on the reference alone and holds its regions against expected values."""
    uart = os.path.join(args.work, "qemu_uart.txt")
    cmd = [args.qemu, "-machine", "virt", "-smp", "32", "-m", "128M", "-bios", "none", "-nographic",
           "-monitor", "none", "-serial", f"file:{uart}", "-device", f"loader,file={args.elf}"]
    try:
        rc = subprocess.run(cmd, timeout=args.timeout).returncode
    except subprocess.TimeoutExpired:
        rc = "a timeout"
    expect = {}
    for line in open(args.checks):
        parts = line.split()
        if len(parts) == 2:
            expect[int(parts[0], 16)] = int(parts[1], 16)
    ref = {}
    for line in open(uart, errors="replace") if os.path.exists(uart) else []:
        parts = line.split()
        if len(parts) == 2 and all(re.fullmatch(r"[0-9a-f]{8}", p) for p in parts):
            ref[int(parts[0], 16) & OFFSET_MASK] = int(parts[1], 16)
    common = [o for o in expect if o in ref]
    bad = [o for o in common if ref[o] != expect[o]]
    for o in bad[:10]:
        print(f"MISMATCH offset {o:#x}: reference {ref[o]:#x}, expected {expect[o]:#x}")
    ok = rc == 0 and common and not bad
    print(f"{'PASS' if ok else 'FAIL'} reference {os.path.basename(args.elf)}: exit {rc}, "
          f"{len(common)} words compared, {len(bad)} wrong")
    return 0 if ok else 1


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--elf", required=True)
    ap.add_argument("--sym", required=True)
    ap.add_argument("--work", required=True)
    ap.add_argument("--rtl-logs", help="directory of the cluster's per-hart commit logs")
    ap.add_argument("--rtl-dump", help="the cluster's final memory of the result regions")
    ap.add_argument("--regions-out", help="write the result regions as offset and size for the harness")
    ap.add_argument("--checks", help="compare the reference's result regions with an expected-value file")
    ap.add_argument("--harts", type=int, default=32)
    ap.add_argument("--qemu", default="qemu-system-riscv64")
    ap.add_argument("--objcopy", default="riscv64-unknown-elf-objcopy")
    ap.add_argument("--timeout", type=int, default=600)
    args = ap.parse_args()
    os.makedirs(args.work, exist_ok=True)

    if args.regions_out:
        with open(args.regions_out, "w") as out:
            for addr, size in regions(args.elf, args.objcopy, args.work):
                out.write(f"{addr & OFFSET_MASK:08x} {size:x}\n")
        return 0

    if args.checks:
        return check_reference(args)

    sym = symbols(args.sym)
    begin, end = sym["alp_stream_begin"], sym["alp_stream_end"]
    rc, log, uart = run_qemu(args, begin, end)
    problems = []
    if rc != 0:
        problems.append(f"reference run ended with {rc}")
    qemu = parse_qemu(log) if os.path.exists(log) else {}
    for hart in range(args.harts):
        compare_hart(hart, os.path.join(args.rtl_logs, f"hart{hart:02d}.log"), qemu.get(hart, []), begin, end,
                     problems)
    words, bad = compare_memory(args.rtl_dump, uart, problems)
    instructions = sum(len(v) for v in qemu.values())
    for p in problems[:40]:
        print(f"MISMATCH {p}")
    verdict = "PASS" if not problems else "FAIL"
    print(f"{verdict} isa-qemu {os.path.basename(args.elf)}: {args.harts} harts, {instructions} reference "
          f"instructions, {words} memory words, {len(problems)} mismatches")
    return 0 if not problems else 1


if __name__ == "__main__":
    sys.exit(main())
