#!/usr/bin/env python3
"""Prove a mutant equivalent to the product at the ports of its unit.

For each id the script copies rtl/ twice into build/mutants/equiv/<id>/, as gold/ and gate/,
strips the concurrent assertions from both (the proof front end does not take them, and they
drive no port), applies the mutant to gate/ only and runs the proof named after the id in this folder: an
.eqy file for the equivalence checker, or an .sby file for a miter. A proof that fails or does
not finish fails the run.
"""
import argparse
import fnmatch
import os
import pathlib
import re
import shutil
import subprocess
import sys

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(HERE.parent))
import run as mutants  # noqa: E402


CONCURRENT = re.compile(r"(\b\w+\s*:\s*)?\b(assert|assume|cover)\s+property\s*\(")


def strip_assertions(text):
    kept = []
    position = 0
    for match in CONCURRENT.finditer(text):
        if match.start() < position:
            continue
        depth = 0
        end = match.end() - 1
        while True:
            depth += {"(": 1, ")": -1}.get(text[end], 0)
            end += 1
            if depth == 0:
                break
        end = text.index(";", end) + 1
        # keep the line count, so that the mutant's line number still holds
        kept.append(text[position:match.start()])
        kept.append("\n" * text.count("\n", match.start(), end))
        position = end
    kept.append(text[position:])
    return "".join(kept)


def prepare(row, work):
    if work.exists():
        shutil.rmtree(work)
    for side in ("gold", "gate"):
        shutil.copytree(ROOT / "rtl", work / side / "rtl")
    applied = mutants.apply(row, work / "gate")
    # a miter holds both copies, so the mutated module takes another name on the gate side
    if (HERE / f"{row['id']}.sby").exists():
        mutated = work / "gate" / row["file"]
        mutated.write_text(re.sub(r"^module (alp_\w+)", r"module \1_gate", mutated.read_text(),
                                  flags=re.M))
    for source in work.glob("*/rtl/**/*.sv"):
        source.write_text(strip_assertions(source.read_text()))
    return applied


def cuts_mutant(eqy, row):
    """True when the proof cuts out as a black box a module that the mutated file defines."""
    patterns = [word for line in eqy.read_text().splitlines() if line.split()[:1] == ["blackbox"]
                for word in line.split()[1:]]
    defined = re.findall(r"^module\s+(\w+)", (ROOT / row["file"]).read_text(), flags=re.M)
    return any(fnmatch.fnmatchcase(name, pattern) for name in defined for pattern in patterns)


def prove(ident, row, work, timeout):
    eqy = HERE / f"{ident}.eqy"
    sby = HERE / f"{ident}.sby"
    if eqy.exists():
        # a black box stands for a module only where both copies hold the same text of it
        if cuts_mutant(eqy, row):
            return "mutated module cut out"
        shutil.copy(eqy, work)
        # the checker gets half of the cores this job may use
        jobs = max(1, len(os.sched_getaffinity(0)) // 2)
        command = ["eqy", "-f", "-j", str(jobs), eqy.name]
    elif sby.exists():
        shutil.copy(sby, work)
        for extra in HERE.glob(f"{ident}_*.sv"):
            shutil.copy(extra, work)
        command = ["sby", "-f", sby.name]
    else:
        return "no proof"
    try:
        result = subprocess.run(command, cwd=work, capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return "time-out"
    log = result.stdout + result.stderr
    (work / "proof.log").write_text(log)
    # the checker can end with status 0 on an undecided partition, so the verdict is read too
    if result.returncode == 0 and re.search(r"DONE \(PASS, rc=0\)", log):
        return "proved"
    return "not proved"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="+")
    parser.add_argument("--timeout", type=int, default=2400)
    parser.add_argument("--build", type=pathlib.Path, default=ROOT / "build" / "mutants" / "equiv")
    args = parser.parse_args()

    rows = {row["id"]: row for row in mutants.load()}
    failed = 0
    for ident in args.ids:
        work = args.build.resolve() / ident
        if ident not in rows:
            outcome = "unknown id"
        elif not prepare(rows[ident], work):
            outcome = "line gone"
        else:
            outcome = prove(ident, rows[ident], work, args.timeout)
        print(f"{ident} {outcome}", flush=True)
        failed += outcome != "proved"
    print("PASS equivalence" if failed == 0 else f"FAIL equivalence: {failed} not proved")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
