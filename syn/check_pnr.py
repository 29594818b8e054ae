#!/usr/bin/env python3
import argparse
import re
import sys

SIGNOFF_LINES = {
    "slack": re.compile(r"slack (\S+) (setup|hold) (-?\d+(?:\.\d+)?)$"),
    "nets": re.compile(r"nets routed (\d+) unrouted (\d+)$"),
    "unrouted": re.compile(r"unrouted (\S+)$"),
    "drc": re.compile(r"drc (\d+)$"),
    "die": re.compile(r"die (\d+(?:\.\d+)?) (\d+(?:\.\d+)?)$"),
    "area": re.compile(r"area cells (\d+) macros (\d+) core (\d+)$"),
    "utilization": re.compile(r"utilization (\d+(?:\.\d+)?)$"),
}


def read_signoff(path, errors):
    figures = {"slack": {}}
    try:
        lines = open(path).read().splitlines()
    except OSError as err:
        errors.append(f"no sign-off report: {err}")
        return figures
    for line in lines:
        if not line.strip():
            continue
        for kind, pattern in SIGNOFF_LINES.items():
            match = pattern.match(line.strip())
            if match:
                break
        else:
            errors.append(f"unparsed line in {path}: {line}")
            continue
        if kind == "slack":
            figures["slack"][(match.group(1), match.group(2))] = float(match.group(3))
        elif kind == "unrouted":
            figures.setdefault("unrouted_names", []).append(match.group(1))
        else:
            figures[kind] = match.groups()
    return figures


def count_router_violations(path, errors):
    """Entries of the router's final violation report; an empty report means none."""
    try:
        lines = open(path).read().splitlines()
    except OSError as err:
        errors.append(f"no router violation report: {err}")
        return None
    count = sum(1 for line in lines if line.startswith("violation type:"))
    if count == 0 and any(line.strip() for line in lines):
        errors.append(f"router violation report not understood: {path}")
        return None
    return count


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--signoff", required=True, help="report written after the final step")
    parser.add_argument("--route-drc", required=True, help="violation report of detailed routing")
    parser.add_argument("--corners", nargs="+", required=True)
    args = parser.parse_args()

    errors = []
    misses = []
    figures = read_signoff(args.signoff, errors)
    router = count_router_violations(args.route_drc, errors)

    rows = []
    for corner in args.corners:
        for check in ("setup", "hold"):
            slack = figures["slack"].get((corner, check))
            if slack is None:
                errors.append(f"no {check} slack for corner {corner}")
                continue
            rows.append((f"worst {check} slack {corner} (ps)", f"{slack:.1f}"))
            if slack < 0:
                misses.append(f"{check} slack {slack:.1f} ps at {corner}")

    if "nets" in figures:
        routed, unrouted = (int(value) for value in figures["nets"])
        rows.append(("signal nets routed", f"{routed} of {routed + unrouted}"))
        if unrouted or routed == 0:
            misses.append(f"{unrouted} nets without wire")
            for name in figures.get("unrouted_names", []):
                print(f"  unrouted: {name}")
    else:
        errors.append("no routed-net count")

    if router is not None:
        rows.append(("router violations", str(router)))
        if router:
            misses.append(f"{router} violations left by the router")

    if "drc" in figures:
        final = int(figures["drc"][0])
        rows.append(("violations on the final layout", str(final)))
        if final:
            misses.append(f"{final} violations on the final layout")
    else:
        errors.append("no design-rule count on the final layout")

    if "die" in figures:
        rows.append(("die (um)", " by ".join(figures["die"])))
    else:
        errors.append("no die size")
    if "area" in figures:
        cells, macros, core = figures["area"]
        rows.append(("cell area (um2)", cells))
        rows.append(("macro area (um2)", macros))
        rows.append(("core area (um2)", core))
    else:
        errors.append("no area")
    if "utilization" in figures:
        rows.append(("core utilization (%)", figures["utilization"][0]))
    else:
        errors.append("no utilization")

    width = max((len(name) for name, _ in rows), default=0)
    for name, value in rows:
        print(f"{name:<{width}}  {value}")
    for error in errors:
        print(f"check-pnr: ERROR {error}")
    for miss in misses:
        print(f"check-pnr: MISS {miss}")
    if errors or misses:
        print("check-pnr: FAIL")
        return 1
    print("check-pnr: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
