#!/usr/bin/env python3
"""Run rows of the mutant table against the arithmetic sweeps instead of their own tests.

Each row is applied to a copy of the tree by the mutant runner's own functions, and every
named target runs on that copy. A failing target is a kill. A build error or a time-out is
not, and neither is a row whose line is gone. Each copy is removed after its run, and its log
is kept beside the copies.
"""

import argparse
import pathlib
import shutil
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "mutants"))
import run as mutants  # noqa: E402


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--ids", nargs="+", required=True)
    parser.add_argument("--targets", nargs="+", required=True)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--build", type=pathlib.Path, required=True)
    args = parser.parse_args()

    rows = {row["id"]: row for row in mutants.load()}
    missing = [i for i in args.ids if i not in rows]
    if missing:
        print("FAIL: no such rows: " + " ".join(missing))
        return 1
    results = []
    for row_id in args.ids:
        for target in args.targets:
            copies = args.build.resolve() / target
            try:
                outcome, seconds = mutants.run(rows[row_id], args.timeout, copies, target)
            except OSError as error:
                outcome, seconds = f"error (not a kill): {error}", 0.0
            log = copies / row_id / "mutant.log"
            if log.exists():
                shutil.copy2(log, copies / f"{row_id}.log")
            shutil.rmtree(copies / row_id, ignore_errors=True)
            results.append((row_id, target, outcome, seconds))
            print(f"{row_id} {rows[row_id]['file']}:{rows[row_id]['line']} {target}: {outcome}, "
                  f"{seconds:.0f} processor s", flush=True)
    killed = sum(1 for r in results if r[2] == "killed")
    print(f"arith mutants: {killed} of {len(results)} runs killed")
    return 0 if killed == len(results) else 1


if __name__ == "__main__":
    sys.exit(main())
