#!/usr/bin/env python3
import argparse
import os
import sys

CHECK_FIGURES = {
    "setup": "worst setup slack WC (ps)",
    "hold": "worst hold slack BC (ps)",
    "nets": "signal nets routed",
    "router": "router violations",
    "final": "violations on the final layout",
}


def read_lines(path):
    try:
        with open(path) as handle:
            return handle.read().splitlines()
    except OSError:
        return None


def read_check(path):
    """Figures and verdict of one check.txt; a missing file or verdict is no pass."""
    lines = read_lines(path)
    if lines is None:
        return {}, "no check.txt"
    figures = {}
    verdict = "no verdict in check.txt"
    for line in lines:
        for key, label in CHECK_FIGURES.items():
            if line.startswith(label + " "):
                figures[key] = line[len(label):].strip()
        if line.startswith("check-pnr: PASS"):
            verdict = "PASS"
        elif line.startswith("check-pnr: FAIL"):
            verdict = "check failed"
    return figures, verdict


def read_job(stem):
    """Exit code, wall time in minutes and largest process in GB of one job."""
    rc_lines = read_lines(stem + ".rc")
    code = None
    if rc_lines and rc_lines[0].strip().lstrip("-").isdigit():
        code = int(rc_lines[0])
    wall = peak = None
    time_lines = read_lines(stem + ".time")
    if time_lines:
        words = time_lines[-1].split()
        if len(words) == 2:
            try:
                wall = float(words[0]) / 60
                peak = int(words[1]) / 1048576
            except ValueError:
                pass
    return code, wall, peak


def number(value, digits):
    return "-" if value is None else f"{value:.{digits}f}"


def unit_views(units_dir, unit):
    results = os.path.join(units_dir, unit, "results", "asap7", unit, "base")
    return [os.path.join(results, unit + suffix) for suffix in (".lef", "_WC.lib", "_BC.lib")]


def layout_row(name, check_path, job_stem, views):
    figures, verdict = read_check(check_path)
    code, wall, peak = read_job(job_stem)
    notes = []
    if code is None:
        notes.append("not run")
    elif code != 0:
        notes.append(f"exit code {code}")
    if verdict != "PASS":
        notes.append(verdict)
    missing = [os.path.basename(view) for view in views
               if not (os.path.isfile(view) and os.path.getsize(view) > 0)]
    if missing:
        notes.append("no " + ", ".join(missing))
    result = "pass" if not notes else "FAIL"
    violations = "-"
    if "router" in figures or "final" in figures:
        violations = f"{figures.get('router', '-')}, {figures.get('final', '-')}"
    row = [name, result, figures.get("setup", "-"), figures.get("hold", "-"),
           figures.get("nets", "-"), violations, number(wall, 1), number(peak, 1),
           "; ".join(notes)]
    return row, not notes


def print_table(header, rows):
    widths = [max(len(str(row[column])) for row in [header] + rows)
              for column in range(len(header))]
    for row in [header] + rows:
        print("  ".join(str(cell).ljust(width) for cell, width in zip(row, widths)).rstrip())


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units-dir", required=True, help="folder of the unit layouts")
    parser.add_argument("--units", nargs="+", required=True)
    parser.add_argument("--top-dir", help="folder of the top level's layout")
    parser.add_argument("--steps-dir", help="folder of the other steps' exit codes")
    parser.add_argument("--steps", nargs="*", default=[])
    args = parser.parse_args()

    rows = []
    failed = []
    for unit in args.units:
        row, passed = layout_row(unit, os.path.join(args.units_dir, unit, "check.txt"),
                                 os.path.join(args.units_dir, unit),
                                 unit_views(args.units_dir, unit))
        rows.append(row)
        if not passed:
            failed.append(unit)
    if args.top_dir:
        row, passed = layout_row("top level", os.path.join(args.top_dir, "check.txt"),
                                 os.path.join(args.steps_dir, "top"), [])
        rows.append(row)
        if not passed:
            failed.append("top level")

    print()
    print_table(["layout", "result", "WC setup (ps)", "BC hold (ps)", "nets routed",
                 "violations", "wall (min)", "peak (GB)", "note"], rows)

    if args.steps:
        step_rows = []
        for step in args.steps:
            stem = os.path.join(args.steps_dir, step)
            code, wall, peak = read_job(stem)
            note = ""
            if code is None:
                result = "FAIL"
                note = "not run"
            elif code != 0:
                result = "FAIL"
                log = [line for line in read_lines(stem + ".log") or [] if line.strip()]
                note = f"exit code {code}" + (f", {log[-1].strip()}" if log else "")
            else:
                result = "pass"
            if code != 0:
                failed.append(step)
            step_rows.append([step, result, number(wall, 1), number(peak, 1), note])
        print()
        print_table(["step", "result", "wall (min)", "peak (GB)", "note"], step_rows)

    print()
    if failed:
        print(f"pnr: FAIL, {len(failed)} failed: {' '.join(failed)}")
        return 1
    print(f"pnr: PASS, {len(rows)} layouts and {len(args.steps)} steps")
    return 0


if __name__ == "__main__":
    sys.exit(main())
