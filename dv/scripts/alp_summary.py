#!/usr/bin/env python3
"""Count the PASS and FAIL lines of a top-level test log; a test without either failed."""
import re
import sys


def main():
    log = open(sys.argv[1]).read().splitlines()
    tests = sys.argv[2:]
    verdict = {}
    for line in log:
        m = re.match(r"^(PASS|FAIL) (\S+):", line)
        if m:
            verdict[m.group(2)] = m.group(1)
    failed = [t for t in tests if verdict.get(t) != "PASS"]
    for t in failed:
        print(f"FAIL {t}: {'no result' if t not in verdict else 'failed'}")
    missed = [line for line in log if "MISSED" in line]
    for line in missed:
        print(f"known issue: {line.strip()}")
    print(f"test-top: {len(tests) - len(failed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
