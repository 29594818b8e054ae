#!/usr/bin/env python3
"""Figures of the performance targets from the top-level run logs, printed beside each target."""
import os
import re
import sys


def results(log):
    values = {}
    text = open(log).read() if os.path.exists(log) else ""
    for m in re.finditer(r"^result\[(\d+)\] = (\d+)$", text, re.M):
        values[int(m.group(1))] = int(m.group(2))
    return values, text


def main():
    run = sys.argv[1]
    rows = []

    lat, _ = results(os.path.join(run, "latency", "sim.log"))
    for name, index, limit in (("local-hit load-to-use", 0, 4), ("remote-slice hit load-to-use", 2, 12),
                               ("miss to own bank load-to-use", 4, 24)):
        if index in lat and index + 1 in lat:
            # the count also holds one cycle into the first load and one out of the final use
            rows.append((name, (lat[index] - 2 * lat[index + 1]) / 64.0, "cycles", "at most", limit))
        else:
            rows.append((name, None, "cycles", "at most", limit))

    fair, _ = results(os.path.join(run, "fairness", "sim.log"))
    rows.append(("fairness, 32nd thread served", fair.get(0), "cycles", "at most", 64))
    fair_atomic, _ = results(os.path.join(run, "fairness_atomic", "sim.log"))
    for name, index in (("fairness beside AMOs", 0), ("fairness beside AMOs and stores", 1),
                        ("fairness beside LR/SC, AMOs and stores", 2)):
        rows.append((name, fair_atomic.get(index), "cycles", "at most", 64))

    _, text = results(os.path.join(run, "barrier", "sim.log"))
    m = re.search(r"^barrier release: (-?\d+) cycles \(no less than (-?\d+)\)", text, re.M)
    rows.append(("barrier release, 32 threads", (int(m.group(2)), int(m.group(1))) if m else None, "cycles",
                 "at most", 6))

    triad, _ = results(os.path.join(run, "triad", "sim.log"))
    bw = triad[1] / triad[0] if triad.get(0) else None
    rows.append(("triad bandwidth, 32 threads", bw, "bytes/cycle", "at least", 32))

    for name, value, unit, sense, limit in rows:
        if value is None:
            verdict, shown = "MISSED (not measured)", "-"
        elif isinstance(value, tuple):
            # bounded by the gaps between a thread's reads
            low, high = value
            shown = f"{low} to {high}"
            verdict = "met" if high <= limit else "MISSED" if low > limit else "MISSED (not resolved)"
        else:
            met = value <= limit if sense == "at most" else value >= limit
            verdict = "met" if met else "MISSED"
            shown = f"{value:.1f}" if isinstance(value, float) else str(value)
        print(f"target {name}: {shown} {unit} ({sense} {limit}) {verdict}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
