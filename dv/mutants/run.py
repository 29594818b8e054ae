#!/usr/bin/env python3
"""Run mutants from the table against their tests, each on a copy of the tree.

A mutant is killed when its test fails, including by the testbench's cycle watchdog. A
build error or a wall-clock time-out is not a kill and is reported as such.
"""
import argparse
import concurrent.futures
import csv
import os
import pathlib
import signal
import shutil
import subprocess
import sys
import threading

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.csv"
BUILD_ERROR_MARKS = ("%Error:", "error: ", "make: *** No rule", "Cannot find file")
# rows settled without their test: proved equivalent, or waived with a reason
SETTLED = ("proved equivalent", "waived")
# relative build and run times of the slowest units
LONG_UNITS = {"thread": 3, "slice": 2, "fpu": 1}


def load():
    lines = [line for line in TABLE.read_text().splitlines() if not line.startswith("#")]
    return list(csv.DictReader(lines))


def save(rows):
    note = TABLE.read_text().splitlines()[0]
    with TABLE.open("w", newline="") as handle:
        handle.write(note + "\n")
        writer = csv.DictWriter(handle, fieldnames=list(rows[0].keys()), lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def copy_tree(destination):
    if destination.exists():
        shutil.rmtree(destination)
    files = subprocess.run(["git", "ls-files", "-co", "--exclude-standard"], cwd=ROOT,
                           capture_output=True, text=True, check=True).stdout.split()
    for name in files:
        source = ROOT / name
        if source.is_file():
            target = destination / name
            target.parent.mkdir(parents=True, exist_ok=True)
            shutil.copy2(source, target)


def apply(row, tree):
    path = tree / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].split("//")[0].strip() != row["old"]:
        # the line may have moved; take its occurrence nearest to the recorded line
        found = [i for i, line in enumerate(lines) if line.split("//")[0].strip() == row["old"]]
        if not found:
            return False
        index = min(found, key=lambda i: abs(i - index))
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def run(row, timeout, build, target):
    """Return the outcome and the processor seconds of the test and everything below it."""
    tree = build / row["id"]
    copy_tree(tree)
    if not apply(row, tree):
        return "line gone", 0.0
    # The test runs in a session of its own, so that a time-out also ends its compilers. Its
    # model is compiled one C++ file per module part rather than in a few large groups, so that
    # a row recompiles only the files of its mutated module and takes the rest from the cache.
    process = subprocess.Popen(["make", "-C", str(tree), target, f"BUILD={tree / 'build'}",
                                "VERILATOR=verilator --output-groups 0 --unroll-count 1"],
                               stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                               start_new_session=True)
    expired = threading.Event()

    def stop():
        expired.set()
        os.killpg(process.pid, signal.SIGKILL)

    timer = threading.Timer(timeout, stop)
    timer.start()
    log = process.stdout.read()
    # reaped here rather than by Popen, to read the processor time of the whole test
    _, status, usage = os.wait4(process.pid, 0)
    timer.cancel()
    process.returncode = os.waitstatus_to_exitcode(status)
    seconds = usage.ru_utime + usage.ru_stime
    (tree / "mutant.log").write_text(log)
    if expired.is_set():
        return "time-out (not a kill)", seconds
    if process.returncode == 0:
        return "survived", seconds
    # a failed assertion comes from a test that built and ran
    if ("PASS" not in log and "FAIL" not in log and "Assertion failed" not in log
            and any(mark in log for mark in BUILD_ERROR_MARKS)):
        return "build error (not a kill)", seconds
    return "killed", seconds


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", nargs="*", help="only the mutants of these units")
    parser.add_argument("--ids", nargs="*")
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--build", type=pathlib.Path, default=ROOT / "build" / "mutants",
                        help="folder of the mutant copies")
    parser.add_argument("--record", action="store_true", help="write the outcomes into the table")
    parser.add_argument("--earlier", action="store_true",
                        help="run each row against its earlier, wider test, to compare costs")
    args = parser.parse_args()

    rows = load()
    # a settled row runs only when named
    selected = [row for row in rows
                if (not args.units or row["unit"] in args.units) and (not args.ids or row["id"] in args.ids)
                and (args.ids or not row["status"].startswith(SETTLED))]
    if not selected:
        print("mutants: no mutant selected")
        return 1
    failed = 0
    done = {}
    seconds = {}
    # The first row of each unit builds alone, longest units first, and the other rows of
    # that unit start only after it, so that they take its unchanged objects from the
    # compiler cache where one is set up.
    waiting = {}
    for row in sorted(selected, key=lambda row: -LONG_UNITS.get(row["unit"], 0)):
        waiting.setdefault(row["unit"], []).append(row)
    build = args.build.resolve()
    target = {row["id"]: (args.earlier and row.get("earlier_test")) or row["test"] for row in selected}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run, group[0], args.timeout, build, target[group[0]["id"]]): group[0]
                   for group in waiting.values()}
        while futures:
            finished, _ = concurrent.futures.wait(futures, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in finished:
                row = futures.pop(future)
                done[row["id"]], seconds[row["id"]] = future.result()
                print(f"done {row['id']} {target[row['id']]}: {done[row['id']]}, {seconds[row['id']]:.0f} processor s",
                      flush=True)
                following = waiting.pop(row["unit"], [])[1:]
                futures.update({pool.submit(run, other, args.timeout, build, target[other["id"]]): other
                                for other in following})
    outcomes = [done[row["id"]] for row in selected]
    for row, outcome in zip(selected, outcomes):
        print(f"{row['id']} {row['unit']:8} {target[row['id']]:32} {seconds[row['id']]:6.0f} s  {outcome}")
        if outcome != "killed" and not row["status"].startswith(SETTLED):
            failed += 1
        if args.record and not args.earlier and not row["status"].startswith(SETTLED):
            row["status"] = outcome
    if args.record:
        save(rows)
    print(f"mutants: {len(selected) - failed} killed, {failed} not killed, "
          f"{sum(seconds.values()) / 60:.1f} processor minutes")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
