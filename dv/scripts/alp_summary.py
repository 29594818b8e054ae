#!/usr/bin/env python3
"""Count the PASS and FAIL lines of a top-level test log; a test without either failed.

The performance targets that alp_targets.py judged are counted like tests. A failing test
or target named in dv/known_failures.txt is reported with its reason and does not fail the
suite. A listed one that passes is reported, so that its line can be removed.
"""
import argparse
import os
import re
import sys

KNOWN = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "known_failures.txt")


def known_failures():
    known = {}
    if os.path.exists(KNOWN):
        for line in open(KNOWN):
            if line.strip() and not line.startswith("#"):
                name, _, reason = line.strip().partition(" ")
                known[name] = reason.strip()
    return known


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--suite", default="test-top")
    parser.add_argument("log")
    parser.add_argument("tests", nargs="*")
    args = parser.parse_args()

    log = open(args.log).read().splitlines()
    verdict = {}
    for line in log:
        m = re.match(r"^(PASS|FAIL) (\S+?):? ", line)
        if m:
            verdict[m.group(2)] = m.group(1)

    known = known_failures()
    failed = []
    listed = []
    for t in args.tests:
        if verdict.get(t) == "PASS":
            if t in known:
                print(f"note: {t} passes but is listed in the known failures")
            continue
        why = "no result" if t not in verdict else "failed"
        if t in known:
            listed.append(t)
            print(f"known failure {t}: {why}, listed: {known[t]}")
        else:
            failed.append(t)
            print(f"FAIL {t}: {why}")
    passed = len(args.tests) - len(failed) - len(listed)
    print(f"{args.suite}: {passed} passed, {len(failed)} failed, {len(listed)} known failures")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
