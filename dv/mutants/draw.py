#!/usr/bin/env python3
"""Draw the mutant lines once and write the mutant table.

Lines are drawn with shuf from the RTL of the units, half from control logic and half
from datapath logic, and each drawn line gets one fault from a fixed list of operators.
An existing table is never redrawn: later draws only add rows.
"""
import argparse
import csv
import pathlib
import random
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.csv"
NOTE = ("# deliberate test bugs: each row is applied to a copy of the tree, never to the product, "
        "and run against the test named in its row")

UNITS = {
    "thread": "test-thread",
    "fpu": "test-fpu",
    "slice": "test-slice",
    "switch": "test-switch",
    "icache": "test-icache",
    "mem": "test-mem",
    "ctrl": "test-ctrl",
    "barrier": "test-barrier",
    "router": "test-router",
    "mesh_if": "test-meshif",
    "block": "test-block",
    "trace": "test-trace",
    "counter": "test-csr",
}

# units that share their folder with another unit: file patterns under rtl/
UNIT_FILES = {
    "router": ["mesh/alp_router*.sv"],
    "mesh_if": ["mesh/alp_mesh_if*.sv"],
    "block": ["block/alp_block*.sv"],
    "trace": ["trace/alp_trace*.sv"],
    "counter": ["thread/alp_thread_hpm.sv", "thread/alp_thread_csr.sv"],
}

# units that take only some lines of a file: the lines that match
UNIT_LINES = {
    ("counter", "rtl/thread/alp_thread_csr.sv"):
        re.compile(r"mcycle|minstret|mcounteren|counter|inhibit|retire_count|hpm"),
}

# files whose own unit test is not the one of their folder
FILE_TESTS = {
    "rtl/thread/alp_thread_csr.sv": "test-csr",
    "rtl/thread/alp_pmp.sv": "test-csr",
    "rtl/thread/alp_thread_mul.sv": "test-csr",
    "rtl/ctrl/alp_axi_iso.sv": "test-ctrl",
}

CONTROL_NAMES = re.compile(
    r"\b\w*(valid|ready|state|gnt|grant|req|ack|kill|stall|hold|busy|full|empty|count|ptr|"
    r"credit|sel|pending|hit|miss|done|start|stop|run|lock|fault|trap|enable|en)\w*\s*(<=|=)")
CONTROL_TOKENS = re.compile(r"\bif\s*\(|\bcase\b|\?|&&|\|\||==|!=")

# the fixed operator list, tried in this order of kinds
OPERATORS = [
    ("eq_to_ne", r"==", "!="),
    ("ne_to_eq", r"!=", "=="),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("lt_to_le", r"(?<=\s)<(?=\s)", "<="),
    ("gt_to_ge", r"(?<=\s)>(?=\s)", ">="),
    ("inc_to_dec", r"\+\s*1'b1", "- 1'b1"),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("drop_not", r"!(?!=)", ""),
    ("drop_invert", r"~", ""),
    ("bitand_to_or", r"(?<![&])&(?![&])", "|"),
    ("xor_to_or", r"\^", "|"),
]


def candidates(unit_dirs):
    rows = []
    for unit, directory in unit_dirs:
        patterns = UNIT_FILES.get(unit, [f"{directory}/*.sv"])
        for path in sorted({path for pattern in patterns for path in (ROOT / "rtl").glob(pattern)}):
            name = str(path.relative_to(ROOT))
            wanted = UNIT_LINES.get((unit, name))
            in_assert = False
            for number, text in enumerate(path.read_text().splitlines(), start=1):
                code = text.split("//")[0].rstrip()
                stripped = code.strip()
                if re.match(r"^\w+\s*:\s*(assert|assume|cover)\b", stripped) or stripped.startswith("assert"):
                    in_assert = not stripped.endswith(";")
                    continue
                if in_assert:
                    in_assert = not stripped.endswith(";")
                    continue
                if not stripped or stripped.startswith((".", "input", "output", "logic", "localparam",
                                                        "parameter", "typedef", "import", "module",
                                                        "end", "begin", "`", "function", "return")):
                    continue
                if not re.search(r"(<=|=)|\bif\s*\(", stripped) or re.match(r"^for\s*\(", stripped):
                    continue
                if wanted and not wanted.search(stripped):
                    continue
                kind = "control" if (CONTROL_TOKENS.search(stripped) or CONTROL_NAMES.search(stripped)) else "data"
                rows.append((unit, name, number, kind, code))
    return rows


def shuf(lines, count, seed):
    source = ROOT / "build" / "mutants" / f"random_{seed}"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes(random.Random(seed).randbytes(1 << 20))
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input="\n".join(lines) + "\n", capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def mutate(code, key):
    choices = [op for op in OPERATORS if re.search(op[1], code)]
    if not choices:
        assign = re.match(r"^(\s*)(\w[\w\[\]\.:]*)\s*<=\s*(.+);$", code)
        if assign:
            return "hold_register", f"{assign.group(1)}{assign.group(2)} <= {assign.group(2)};"
        return None
    name, pattern, replacement = random.Random(key).choice(choices)
    matches = list(re.finditer(pattern, code))
    match = matches[random.Random(key + "m").randrange(len(matches))]
    return name, code[:match.start()] + replacement + code[match.end():]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", type=int, default=2026)
    parser.add_argument("--units", nargs="*", help="draw only from these units")
    args = parser.parse_args()

    existing = []
    if TABLE.exists():
        existing = [row for row in csv.DictReader(l for l in TABLE.read_text().splitlines() if not l.startswith("#"))]
    taken = {(row["file"], row["line"]) for row in existing}
    # a row's line may have moved since its draw, so its text is taken as well
    taken_text = {(row["file"], row["old"]) for row in existing}

    unit_dirs = [(unit, unit) for unit in (args.units or UNITS)]
    pool = [row for row in candidates(unit_dirs)
            if (row[1], str(row[2])) not in taken and (row[1], row[4].strip()) not in taken_text]
    keyed = {f"{row[1]}:{row[2]}": row for row in pool}
    control = [key for key, row in keyed.items() if row[3] == "control"]
    data = [key for key, row in keyed.items() if row[3] == "data"]

    half = args.count // 2
    # every candidate is shuffled, so that lines without an operator never leave a draw short
    drawn = shuf(control, len(control), args.seed) + shuf(data, len(data), args.seed + 1)
    rows = list(existing)
    # ids are never reused, also after a row has left the table
    next_id = max((int(row["id"][1:]) for row in existing), default=0) + 1
    per_kind = {"control": 0, "data": 0}
    limit = {"control": half, "data": args.count - half}
    for key in drawn:
        unit, file, number, kind, code = keyed[key]
        if per_kind[kind] >= limit[kind]:
            continue
        result = mutate(code, key)
        if result is None:
            continue
        operator, new = result
        rows.append({"id": f"M{next_id:02d}", "unit": unit, "file": file, "line": str(number), "kind": kind,
                     "operator": operator, "old": code.strip(), "new": new.strip(), "test": FILE_TESTS.get(file, UNITS[unit]),
                     "earlier_test": "", "status": "not run"})
        next_id += 1
        per_kind[kind] += 1

    fields = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test", "earlier_test", "status"]
    with TABLE.open("w", newline="") as handle:
        handle.write(NOTE + "\n")
        writer = csv.DictWriter(handle, fieldnames=fields, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)
    print(f"{len(rows) - len(existing)} rows drawn, {len(rows)} in the table")
    return 0


if __name__ == "__main__":
    sys.exit(main())
