#!/usr/bin/env python3

import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
FORMAL = ROOT / "dv" / "formal"
PROPERTY_RE = re.compile(r"(\b\w+\s*:\s*)?\b(assert|assume|cover)\s+property\s*\(")

# processor seconds of each proof in the last measured run, so that the
# longest ones start first; a proof not listed starts ahead of all of them
RUN_TIME = {
    "switch_req": 470,
    "switch_req_reach": 182,
    "switch_req_live": 146,
    "router_order_d4": 146,
    "mesh_if_resets": 126,
    "router_credits_d4": 107,
    "block_data": 88,
    "mem_switch_paths": 81,
    "router_full_d4": 73,
    "router_credits_d1": 70,
    "router_order_d1": 69,
    "trace_loss": 61,
    "switch_rsp": 57,
    "mem_switch_live": 45,
    "router_order": 34,
    "router_credits": 30,
    "block_timeout": 26,
    "switch_rsp_dst": 24,
    "router_full": 17,
    "barrier_full": 15,
    "mesh_if_answers": 15,
    "trace_order": 11,
    "mesh_if_egress": 11,
    "switch_rsp_live": 14,
    "switch_rsp_paths": 14,
    "switch_rsp_dst_mesh": 4,
    "trace_reach": 2,
    "barrier_reduced": 3,
    "mem_remap_full": 3,
    "fifo_depth4": 3,
    "switch_rsp_src": 2,
    "fifo_depth3": 1,
    "fifo_depth1": 1,
    "rr_arb_n9": 1,
    "rr_arb_n5": 1,
    "rr_arb_n4": 1,
    "mem_remap_reduced": 1,
}


def strip_properties(text):
    # the proof front end takes no implications or sequences, so the
    # designers' concurrent assertions are dropped from the proof copy
    out = []
    pos = 0
    for match in PROPERTY_RE.finditer(text):
        if match.start() < pos:
            continue
        depth = 0
        end = match.end() - 1
        while True:
            if text[end] == "(":
                depth += 1
            elif text[end] == ")":
                depth -= 1
                if depth == 0:
                    break
            end += 1
        end = text.index(";", end) + 1
        out.append(text[pos:match.start()])
        out.append("\n" * text.count("\n", match.start(), end))
        pos = end
    out.append(text[pos:])
    return "".join(out)


def prepare_rtl(build):
    rtl = build / "rtl"
    if rtl.exists():
        shutil.rmtree(rtl)
    for source in (ROOT / "rtl").rglob("*.sv"):
        target = rtl / source.relative_to(ROOT / "rtl")
        target.parent.mkdir(parents=True, exist_ok=True)
        target.write_text(strip_properties(source.read_text()))
    return rtl


def read_faults():
    faults = []
    lines = [line for line in (FORMAL / "faults.txt").read_text().splitlines()
             if line.strip() and not line.startswith("#")]
    for index in range(0, len(lines), 3):
        head, old, new = lines[index:index + 3]
        if not (old.startswith("- ") and new.startswith("+ ")) or len(head.split()) != 3:
            sys.exit(f"bad fault entry: {head}")
        proof, path, name = head.split()
        faults.append(dict(proof=proof, file=path, property=name, old=old[2:], new=new[2:]))
    return faults


def run_sby(sby, workdir, rtl, task, timeout):
    # abc can hang when TMPDIR is long, so it gets a short one
    env = dict(os.environ, ALP_FORMAL_RTL=str(rtl), TMPDIR="/tmp")

    # sby would otherwise join the jobserver of a calling make, or run the base
    # case and the induction step of smtbmc side by side, so it gets one process
    for name in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL"):
        env.pop(name, None)
    command = ["sby", "-j", "1", "-f", str(sby), "-d", str(workdir)]
    if task:
        command.append(task)

    # the proof's processor time is read from its own exit, because other
    # proofs end in between
    log_path = workdir.parent / (workdir.name + ".log")
    timed_out = threading.Event()
    with open(log_path, "w") as log_file:
        process = subprocess.Popen(command, cwd=ROOT, env=env, stdout=log_file,
                                   stderr=subprocess.STDOUT, start_new_session=True)

        def stop():
            timed_out.set()
            os.killpg(process.pid, signal.SIGKILL)

        timer = threading.Timer(timeout, stop)
        timer.start()
        _, _, usage = os.wait4(process.pid, 0)
        timer.cancel()
        process.returncode = 0
    log = log_path.read_text()
    status = "ERROR"
    for line in log.splitlines():
        found = re.search(r"DONE \((\w+)", line)
        if found:
            status = found.group(1)
    if timed_out.is_set():
        status = "TIMEOUT"
    return status, log, usage.ru_utime + usage.ru_stime


def proofs(selected, excluded=()):
    found = []
    for sby in sorted(FORMAL.glob("*/*.sby")):
        tasks = []
        in_tasks = False
        for line in sby.read_text().splitlines():
            if line.startswith("["):
                in_tasks = line.strip() == "[tasks]"
                continue
            if in_tasks and line.strip():
                tasks.append(line.split()[0])
        name = sby.parent.name
        for task in tasks or [None]:
            label = f"{name}_{task}" if task else name
            if label in excluded or name in excluded:
                continue
            if not selected or name in selected or label in selected:
                found.append((label, sby, task))
    return found


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/formal")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--faults", action="store_true")
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("--exclude", action="append", default=[])
    parser.add_argument("only", nargs="*")
    args = parser.parse_args()
    build = (ROOT / args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    rtl = prepare_rtl(build)

    jobs = []
    if args.faults:
        proof_list = {label: (sby, task) for label, sby, task in proofs([])}
        for index, fault in enumerate(read_faults()):
            if args.only and fault["proof"] not in args.only:
                continue
            copy = build / "faults" / f"f{index:02d}" / "rtl"
            if copy.exists():
                shutil.rmtree(copy)
            shutil.copytree(rtl, copy)
            target = copy / fault["file"]
            text = target.read_text()
            if text.count(fault["old"]) != 1:
                sys.exit(f"fault {index}: '{fault['old']}' is not found exactly once")
            target.write_text(text.replace(fault["old"], fault["new"]))
            sby, task = proof_list[fault["proof"]]
            # keep only the property under test, so that an earlier failure
            # of another one cannot stand in for it
            name = fault["property"]
            keep = f"chformal -assert -remove c:* c:{name} c:*.{name} %u %d"
            text = re.sub(r"^((\w+: )?)(prep .*)$",
                          lambda line: f"{line.group(0)}\n{line.group(1)}{keep}",
                          sby.read_text(), flags=re.M)
            sby = copy.parent / sby.name
            sby.write_text(text)
            jobs.append((f"fault {index:02d} {fault['proof']}", fault["proof"], sby, task,
                         copy.parent / "run", copy, fault))
    else:
        for label, sby, task in proofs(args.only, args.exclude):
            jobs.append((label, label, sby, task, build / label, rtl, None))
    if not jobs:
        sys.exit("no proof selected")
    jobs.sort(key=lambda job: -RUN_TIME.get(job[1], float("inf")))

    def work(job):
        label, _, sby, task, workdir, tree, fault = job
        start = time.monotonic()
        status, log, processor = run_sby(sby, workdir, tree, task, args.timeout)
        times = f"{processor:.0f} s processor, {time.monotonic() - start:.0f} s wall"
        if fault is None:
            return label, status == "PASS", f"{status}, {times}", processor
        named = any(fault["property"] in line for line in log.splitlines()
                    if "ssert" in line and "fail" in line)
        caught = status == "FAIL" and named
        note = f"{status}, {fault['property']} " + ("failed" if named else "held")
        return label, caught, f"{note}, {times}", processor

    failures = 0
    total = 0.0
    start = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for done in concurrent.futures.as_completed([pool.submit(work, job) for job in jobs]):
            label, good, note, processor = done.result()
            print(f"{'ok  ' if good else 'BAD '} {label}: {note}", flush=True)
            failures += not good
            total += processor
    if args.faults:
        print("a fault passes when its proof fails on the named property")
    print(f"formal: {len(jobs) - failures} passed, {failures} failed, "
          f"{total / 60:.1f} processor minutes, {(time.monotonic() - start) / 60:.1f} minutes wall")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
