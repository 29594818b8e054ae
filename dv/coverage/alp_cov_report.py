#!/usr/bin/env python3
"""Merge coverage data files and report line, branch and cover-point coverage of the RTL."""

import argparse
import collections
import fnmatch
import os
import re
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
KINDS = ("line", "branch", "user")


def relative(path):
    path = os.path.normpath(path)
    if os.path.isabs(path) and path.startswith(ROOT + os.sep):
        path = path[len(ROOT) + 1:]
    return path


def counted(path):
    return path.startswith("rtl/") and not path.startswith("rtl/macros/") and path.endswith(".sv")


def unit_of(path):
    return path.split("/")[1]


NAMES = {}


def read_points(dat):
    """Points of a merged file, keyed by source position; instances of one module are merged."""
    points = collections.defaultdict(int)
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(dat, encoding="latin-1") as f:
        for text in f:
            match = pattern.match(text.rstrip("\n"))
            if not match:
                continue
            fields = {}
            for item in match.group(1).split("\x01"):
                if "\x02" in item:
                    key, value = item.split("\x02", 1)
                    fields[key] = value
            kind = fields.get("t", "")
            if kind not in KINDS:
                continue
            path = relative(fields.get("f", ""))
            # a line point holds the span of source lines it stands for; a cover point is
            # folded over its instances like the other points, and named by the first one
            name = fields.get("S", "") if kind == "line" else ""
            key = (path, int(fields.get("l", "0")), int(fields.get("n", "0")), kind,
                   fields.get("o", ""), name)
            if kind == "user":
                NAMES.setdefault(key, fields.get("h", ""))
            points[key] += int(match.group(2))
    return points


def read_exclusions(path):
    rules = []
    with open(path, encoding="utf-8") as f:
        for number, text in enumerate(f, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = [p.strip() for p in text.split("|")]
            if len(parts) != 4 or parts[1] not in KINDS + ("all",) or not parts[3]:
                sys.exit(f"{path}:{number}: expected 'file | kind | pattern | reason'")
            rule = {"file": parts[0], "kind": parts[1], "reason": parts[3],
                    "where": f"{path}:{number}", "hits": 0, "pattern": None, "range": None}
            # "from A to B" covers every line from one matching A to the next one matching B
            span = re.fullmatch(r"from (.+) to (.+)", parts[2])
            if span:
                rule["range"] = (re.compile(span.group(1)), re.compile(span.group(2)))
            else:
                rule["pattern"] = re.compile(parts[2])
            rules.append(rule)
    return rules


SOURCES = {}


def source_line(path, line):
    if path not in SOURCES:
        try:
            with open(os.path.join(ROOT, path), encoding="utf-8") as f:
                SOURCES[path] = f.read().splitlines()
        except OSError:
            SOURCES[path] = []
    lines = SOURCES[path]
    return lines[line - 1] if 0 < line <= len(lines) else ""


def span_lines(span, line):
    lines = set()
    for part in filter(None, span.split(",")):
        first, _, last = part.partition("-")
        if first.isdigit():
            lines.update(range(int(first), int(last or first) + 1))
    return lines or {line}


def in_range(path, line, start, end):
    source_line(path, 1)
    inside = False
    for number, text in enumerate(SOURCES[path], 1):
        if not inside and start.search(text):
            inside = True
        if inside and number == line:
            return True
        if inside and end.search(text):
            inside = False
        if number >= line:
            return False
    return False


def excluded(key, rules):
    path, line, _, kind, comment, name = key
    for rule in rules:
        if not fnmatch.fnmatch(path, rule["file"]) or rule["kind"] not in (kind, "all"):
            continue
        if rule["range"]:
            hit = in_range(path, line, *rule["range"])
        else:
            # a source pattern sees the point's line and the line after it
            text = (f"{NAMES.get(key, '')} {comment}" if kind == "user" else
                    source_line(path, line) + "\n" + source_line(path, line + 1))
            hit = rule["pattern"].search(text)
        if hit:
            rule["hits"] += 1
            return True
    return False


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def known_failures():
    """Targets and top-level tests listed as known failures, with their reasons."""
    known = {}
    for path in (os.path.join(ROOT, "dv", "known_failures.txt"), os.path.join(ROOT, "tools", "known_failures.txt")):
        if os.path.isfile(path):
            for text in open(path, encoding="utf-8"):
                if text.strip() and not text.startswith("#"):
                    name, _, reason = text.strip().partition(" ")
                    known[name] = reason.strip()
    return known


def find_runs(expected, folders):
    """Data file and exit code of every expected run, each from exactly one folder."""
    runs = []
    for entry in expected:
        suite, _, name = entry.rpartition(":")
        found = [os.path.join(f, name + ".dat") for f in folders if os.path.isfile(os.path.join(f, name + ".dat"))]
        rc_files = [os.path.join(f, name + ".rc") for f in folders if os.path.isfile(os.path.join(f, name + ".rc"))]
        rc = open(rc_files[0]).read().strip() if len(rc_files) == 1 else None
        runs.append((suite, name, found, rc))
    return runs


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--min", type=float, default=90.0)
    ap.add_argument("--exclusions", required=True)
    ap.add_argument("--out", required=True)
    ap.add_argument("--expected", required=True, help="file of suite:run words, one per expected run")
    ap.add_argument("--data", action="append", default=[], help="folder of <run>.dat and <run>.rc files")
    ap.add_argument("--worst", type=int, default=12)
    ap.add_argument("--count-failing", action="store_true",
                    help="also merge runs that failed their own checks")
    args = ap.parse_args()

    expected = open(args.expected).read().split()
    if not expected:
        print("coverage: FAIL, no expected runs")
        return 1
    print(f"coverage: {len(expected)} runs expected in {len(args.data)} data folders")
    os.makedirs(args.out, exist_ok=True)

    # A run that failed its own checks is left out unless asked for, because what it
    # exercised was not shown to work, and it fails the target either way. A run of a
    # suite or top-level test in the known-failure lists is named and does not fail it.
    known = known_failures()
    failures = []
    present = []
    for suite, name, found, rc in find_runs(expected, args.data):
        listed = known.get(name, known.get(suite)) if (name in known or suite in known) else None
        if len(found) > 1:
            print(f"note: run {name} has data in {len(found)} folders")
            failures.append(f"run {name} has data in {len(found)} folders")
            continue
        if not found:
            problem = f"no coverage data from run {name} ({suite})"
        elif rc != "0":
            problem = f"run {name} ({suite}) failed its own checks (exit {rc or 'not recorded'})"
        else:
            present.append(found[0])
            continue
        if found and args.count_failing:
            present.append(found[0])
        if listed is not None:
            print(f"known failure: {problem}, not counted, listed: {listed}")
        else:
            print(f"note: {problem}")
            failures.append(problem)
    if not present:
        print("coverage: FAIL, no data")
        return 1

    # merge and annotate with the simulator's own coverage tool
    merged = os.path.join(args.out, "merged.dat")
    subprocess.run(["verilator_coverage", "--write", merged] + present, check=True)
    subprocess.run(["verilator_coverage", "--annotate", os.path.join(args.out, "annotated"),
                    "--annotate-min", "1", merged], check=True, stdout=subprocess.DEVNULL)

    rules = read_exclusions(args.exclusions)
    points = read_points(merged)
    totals = collections.defaultdict(lambda: [0, 0])
    uncovered = []
    excluded_count = collections.Counter()
    source_lines = {}
    for key, count in sorted(points.items()):
        path, line, _, kind, comment, name = key
        if kind == "user":
            if path.startswith("rtl/macros/"):
                continue
        elif not counted(path):
            continue
        skip = excluded(key, rules)
        if skip:
            excluded_count[kind] += 1
        if kind == "line":
            # source lines: hit when any point over them was hit, excluded when only excluded points are
            for number in span_lines(name, line):
                hit, kept = source_lines.get((path, number), (False, False))
                source_lines[(path, number)] = (hit or (count > 0 and not skip), kept or not skip)
            continue
        if skip:
            continue
        group = ("cover", "") if kind == "user" else (kind, path)
        totals[group][1] += 1
        if count:
            totals[group][0] += 1
        else:
            uncovered.append(key)
    for (path, number), (hit, kept) in sorted(source_lines.items()):
        if not kept:
            continue
        totals[("line", path)][1] += 1
        if hit:
            totals[("line", path)][0] += 1
        else:
            uncovered.append((path, number, 0, "line", "", ""))

    # per file, per unit, total
    files = sorted({path for kind, path in totals if kind != "cover"})
    units = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    rows = []
    for path in files:
        figures = {}
        for kind in ("line", "branch"):
            hit, total = totals.get((kind, path), [0, 0])
            units[unit_of(path)][kind][0] += hit
            units[unit_of(path)][kind][1] += total
            units["total"][kind][0] += hit
            units["total"][kind][1] += total
            figures[kind] = (hit, total)
        rows.append((path, figures))

    report = []

    def emit(text=""):
        print(text)
        report.append(text)

    emit(f"{'unit':<10} {'lines':>16} {'branches':>16}")
    for unit in sorted(u for u in units if u != "total") + ["total"]:
        cells = []
        missed = []
        for kind in ("line", "branch"):
            hit, total = units[unit][kind]
            value = percent(hit, total)
            cells.append(f"{hit:>5}/{total:<5} {value:5.1f}%")
            if value < args.min:
                missed.append(f"{kind} {value:.1f}%")
        flag = f"  MISSED ({', '.join(missed)} < {args.min:g}%)" if missed else ""
        emit(f"{unit:<10} {cells[0]:>16} {cells[1]:>16}{flag}")
        if missed:
            failures.append(f"{unit}: {', '.join(missed)}")

    emit("")
    emit(f"least covered files (lines and branches together)")
    worst = sorted(rows, key=lambda r: percent(r[1]["line"][0] + r[1]["branch"][0],
                                               r[1]["line"][1] + r[1]["branch"][1]))
    for path, figures in worst[:args.worst]:
        emit(f"  {path:<40} line {percent(*figures['line']):5.1f}% "
             f"({figures['line'][1] - figures['line'][0]} missed)  branch "
             f"{percent(*figures['branch']):5.1f}% ({figures['branch'][1] - figures['branch'][0]} missed)")

    hit, total = totals.get(("cover", ""), [0, 0])
    emit("")
    emit(f"cover points: {hit} of {total} hit")
    for key in uncovered:
        if key[3] == "user":
            name = NAMES.get(key) or key[4]
            emit(f"  MISSED cover point {name} ({key[0]}:{key[1]})")
            failures.append(f"cover point {name}")

    emit("")
    emit(f"excluded points: {excluded_count['line']} line, {excluded_count['branch']} branch, "
         f"{excluded_count['user']} cover points")
    for rule in rules:
        if rule["hits"] == 0:
            emit(f"warning: exclusion {rule['where']} matches nothing")

    with open(os.path.join(args.out, "uncovered.txt"), "w") as f:
        for path, line, column, kind, comment, name in uncovered:
            text = source_line(path, line).strip()
            label = NAMES.get((path, line, column, kind, comment, name), "") if kind == "user" else comment
            f.write(f"{path}:{line} {kind} {label}  {text}\n")
    with open(os.path.join(args.out, "coverage.txt"), "w") as f:
        f.write("\n".join(report) + "\n")

    if failures:
        print(f"coverage: FAIL ({len(failures)} problems)")
        for text in failures:
            print(f"  {text}")
        return 1
    print("coverage: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
