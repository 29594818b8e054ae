#!/usr/bin/env python3
"""Judge the performance targets named on the command line on the figures in the run logs.

Each target gets one PASS or FAIL line, which alp_summary.py counts like a test. A target
is missed when its figure is beyond its limit and not measured when its log or its figure is
missing, and either fails.
"""
import os
import re
import sys


def results(text):
    return {int(i): int(v) for i, v in re.findall(r"^result\[(\d+)\] = (\d+)$", text, re.M)}


def result(index):
    return lambda text: results(text).get(index)


def chase(index):
    # the count also holds one cycle into the first load and one out of the final use
    def figure(text):
        r = results(text)
        return (r[index] - 2 * r[index + 1]) / 64.0 if index in r and index + 1 in r else None
    return figure


def bandwidth(text):
    r = results(text)
    return r[1] / r[0] if r.get(0) and 1 in r else None


def release(label):
    # a release lies between the last read that still showed the phase and the first that
    # showed it released, so the upper bound is judged and the lower one is shown beside it
    def figure(text):
        m = re.search(rf"^{re.escape(label)}: (-?\d+) cycles \(no less than (-?\d+)\)", text, re.M)
        return (int(m.group(1)), f"{m.group(2)} to {m.group(1)}") if m else None
    return figure


# name: log below the run folder, figure, unit, sense, limit
TARGETS = {
    "target-local_hit": ("latency/sim.log", chase(0), "cycles", "at most", 4),
    "target-remote_hit": ("latency/sim.log", chase(2), "cycles", "at most", 12),
    "target-own_bank_miss": ("latency/sim.log", chase(4), "cycles", "at most", 24),
    "target-fairness": ("fairness/sim.log", result(0), "cycles", "at most", 64),
    "target-fairness_amo": ("fairness_atomic/sim.log", result(0), "cycles", "at most", 64),
    "target-fairness_amo_store": ("fairness_atomic/sim.log", result(1), "cycles", "at most", 64),
    "target-fairness_amo_lrsc": ("fairness_atomic/sim.log", result(2), "cycles", "at most", 64),
    "target-fairness_amo_word": ("fairness_atomic/sim.log", result(3), "cycles", "at most", 64),
    "target-fairness_amo_word_dense": ("fairness_atomic/sim.log", result(4), "cycles", "at most", 64),
    "target-fairness_amo_set": ("fairness_atomic/sim.log", result(5), "cycles", "at most", 64),
    "target-fairness_fill_t3_s7": ("fairness_fill/sim.log", result(0), "cycles", "at most", 64),
    "target-fairness_fill_t3_s7_refill": ("fairness_fill/sim.log", result(2), "cycles", "at most", 64),
    "target-fairness_fill_t17_s7": ("fairness_fill/sim.log", result(6), "cycles", "at most", 64),
    "target-fairness_fill_t17_s7_refill": ("fairness_fill/sim.log", result(8), "cycles", "at most", 64),
    "target-fairness_fill_t16_s0": ("fairness_fill/sim.log", result(12), "cycles", "at most", 64),
    "target-fairness_fill_t16_s0_refill": ("fairness_fill/sim.log", result(14), "cycles", "at most", 64),
    "target-fairness_fill_t25_s6": ("fairness_fill/sim.log", result(18), "cycles", "at most", 64),
    "target-fairness_fill_t25_s6_refill": ("fairness_fill/sim.log", result(20), "cycles", "at most", 64),
    "target-fairness_fill_t26_s3": ("fairness_fill/sim.log", result(24), "cycles", "at most", 64),
    "target-fairness_fill_t26_s3_refill": ("fairness_fill/sim.log", result(26), "cycles", "at most", 64),
    "target-fairness_cold_load": ("fairness_cold/sim.log", result(0), "cycles", "at most", 64),
    "target-fairness_cold_store": ("fairness_cold/sim.log", result(1), "cycles", "at most", 64),
    "target-fairness_cold_lrsc": ("fairness_cold/sim.log", result(2), "cycles", "at most", 64),
    "target-fairness_cold_amo_line": ("fairness_cold/sim.log", result(3), "cycles", "at most", 64),
    "target-fairness_cold_amo_word": ("fairness_cold/sim.log", result(4), "cycles", "at most", 64),
    "target-fairness_cold_amo_own": ("fairness_cold/sim.log", result(5), "cycles", "at most", 64),
    "target-barrier": ("barrier/sim.log", release("barrier release"), "cycles", "at most", 6),
    "target-triad": ("triad/sim.log", bandwidth, "bytes/cycle", "at least", 32),
    "target-top2x2-global": ("global.log", release("release global"), "cycles", "at most", 24),
    "target-top2x2-reset_waiting": ("reset_waiting.log", release("release global after rejoin"), "cycles",
                                    "at most", 24),
    "target-top2x2-reset_arrived": ("reset_arrived.log", release("release global after an arrived reset"),
                                    "cycles", "at most", 24),
    "target-top2x2-reset_forwarder": ("reset_forwarder.log", release("release global through a reset forwarder"),
                                      "cycles", "at most", 24),
    "target-top2x2-restart": ("restart.log", release("release global after a software restart"), "cycles",
                              "at most", 24),
}


def main():
    run = sys.argv[1]
    for name in sys.argv[2:]:
        if name not in TARGETS:
            print(f"FAIL {name}: no such target")
            continue
        log, figure, unit, sense, limit = TARGETS[name]
        path = os.path.join(run, log)
        value = figure(open(path).read()) if os.path.isfile(path) else None
        if value is None:
            print(f"FAIL {name}: not measured, no figure in {log} ({sense} {limit} {unit})")
            continue
        if isinstance(value, tuple):
            value, shown = value
        else:
            shown = f"{value:.1f}" if isinstance(value, float) else str(value)
        met = value <= limit if sense == "at most" else value >= limit
        print(f"{'PASS' if met else 'FAIL'} {name}: {shown} {unit} ({sense} {limit}){'' if met else ' missed'}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
