#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

NUMBER = r"-?\d+(?:\.\d+)?"
COUNT = r"(\d+|unchecked)"

SIGNOFF_LINES = {
    "slack": re.compile(rf"slack (\S+) (setup|hold) ({NUMBER}|none)$"),
    "clock": re.compile(rf"clock (\S+) (?:virtual|source (\S+)) period ({NUMBER})$"),
    "ports": re.compile(rf"ports (inputs|outputs) (\d+) undelayed {COUNT}$"),
    "undelayed": re.compile(r"undelayed (inputs|outputs) (\S+)$"),
    "registers": re.compile(rf"registers (\d+) unclocked {COUNT}$"),
    "unclocked": re.compile(r"unclocked (\S+)$"),
    "endpoints": re.compile(rf"endpoints unconstrained {COUNT}$"),
    "unconstrained": re.compile(r"unconstrained (\S+)$"),
    "loops": re.compile(rf"loops {COUNT}$"),
    "parasitics": re.compile(r"parasitics (extracted|estimated)$"),
    "nets": re.compile(r"nets routed (\d+) unrouted (\d+)$"),
    "unrouted": re.compile(r"unrouted (\S+)$"),
    "supply": re.compile(
        r"supply (\S+) (power|ground) (?:unchecked|shapes (\d+) instances (\d+) other (\d+))$"),
    "supply_pins": re.compile(r"supply pins (\d+) unconnected (\d+)$"),
    "unpowered": re.compile(r"unpowered (\S+)$"),
    "drc": re.compile(r"drc (\d+|unchecked)$"),
    "die": re.compile(rf"die ({NUMBER}) ({NUMBER})$"),
    "area": re.compile(r"area cells (\d+) macros (\d+) core (\d+)$"),
    "utilization": re.compile(rf"utilization ({NUMBER})$"),
}
LISTED = {"slack", "clock", "supply", "undelayed", "unclocked", "unconstrained", "unrouted",
          "unpowered"}


def read_signoff(path, errors):
    figures = {kind: [] for kind in LISTED}
    figures["ports"] = {}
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
        if kind in LISTED:
            figures[kind].append(match.groups())
        elif kind == "ports":
            figures["ports"][match.group(1)] = match.groups()[1:]
        elif kind in figures:
            errors.append(f"figure given twice in {path}: {line}")
        else:
            figures[kind] = match.groups()
    return figures


def read_sdc_clocks(path, errors):
    """Clocks of the SDC as {name: (port or None, period)}, periods literal or $clock_period."""
    try:
        text = open(path).read()
    except OSError as err:
        errors.append(f"no SDC: {err}")
        return {}
    variables = dict(re.findall(rf"^set (\w+) ({NUMBER})\s*$", text, re.M))
    clocks = {}
    for line in text.splitlines():
        if not line.startswith("create_clock"):
            continue
        match = re.match(
            r"create_clock -name (\S+) -period (\$\w+|[\d.]+)(?: \[get_ports \{?(\w+)\}?\])?\s*$",
            line)
        period = None
        if match:
            token = match.group(2)
            period = variables.get(token[1:]) if token.startswith("$") else token
        if period is None:
            errors.append(f"SDC clock not understood: {line}")
            continue
        clocks[match.group(1)] = (match.group(3), float(period))
    if not clocks:
        errors.append(f"no clock in {path}")
    return clocks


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


def check_count(rows, misses, errors, name, count, total, miss, names=()):
    if count == "unchecked":
        errors.append(f"{name} not checked")
        rows.append((name, "unchecked"))
        return
    rows.append((name, count if total is None else f"{count} of {total}"))
    if int(count):
        misses.append(f"{count} {miss}")
        for item in names:
            print(f"  {miss}: {item}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--signoff", required=True, help="report written after the final step")
    parser.add_argument("--route-drc", required=True, help="violation report of detailed routing")
    parser.add_argument("--corners", nargs="+", required=True)
    parser.add_argument("--sdc", default=Path(__file__).with_name("alp_cluster.sdc"),
                        help="SDC whose clocks the layout must have")
    args = parser.parse_args()

    errors = []
    misses = []
    figures = read_signoff(args.signoff, errors)
    router = count_router_violations(args.route_drc, errors)
    stated = read_sdc_clocks(args.sdc, errors)

    rows = []
    slacks = {(corner, check): value for corner, check, value in figures["slack"]}
    for corner in args.corners:
        for check in ("setup", "hold"):
            slack = slacks.get((corner, check))
            if slack is None:
                errors.append(f"no {check} slack for corner {corner}")
                continue
            if slack == "none":
                rows.append((f"worst {check} slack {corner} (ps)", "no path timed"))
                misses.append(f"no path timed for {check} at {corner}")
                continue
            rows.append((f"worst {check} slack {corner} (ps)", f"{float(slack):.1f}"))
            if float(slack) < 0:
                misses.append(f"{check} slack {float(slack):.1f} ps at {corner}")

    # clocks of the layout against those of the SDC
    clocks = {}
    for name, source, period in figures["clock"]:
        clocks.setdefault(name, []).append((source, float(period)))
    for name, (port, period) in stated.items():
        found = clocks.get(name)
        if not found:
            misses.append(f"no clock {name} in the layout")
            continue
        sources = sorted(source or "virtual" for source, _ in found)
        rows.append((f"clock {name} (ps)", f"{found[0][1]:.1f} on {', '.join(sources)}"))
        if sources != [port or "virtual"]:
            misses.append(f"clock {name} on {', '.join(sources)}, not {port or 'virtual'}")
        if any(abs(value - period) > 0.05 for _, value in found):
            misses.append(f"clock {name} period {found[0][1]:.1f} ps, not {period:.1f} ps")
    for name in sorted(set(clocks) - set(stated)):
        misses.append(f"clock {name} is not in the SDC")

    for direction in ("inputs", "outputs"):
        if direction not in figures["ports"]:
            errors.append(f"no delay count of the {direction}")
            continue
        total, count = figures["ports"][direction]
        names = [name for side, name in figures["undelayed"] if side == direction]
        check_count(rows, misses, errors, f"{direction} without min and max delay", count, total,
                    f"{direction[:-1]} ports without min or max delay", names)

    if "registers" in figures:
        total, count = figures["registers"]
        rows.append(("registers", total))
        check_count(rows, misses, errors, "register clock pins without clock", count, None,
                    "register clock pins without clock", [n for n, in figures["unclocked"]])
    else:
        errors.append("no count of registers without clock")
    if "endpoints" in figures:
        check_count(rows, misses, errors, "unconstrained endpoints", figures["endpoints"][0],
                    None, "endpoints without required time",
                    [n for n, in figures["unconstrained"]])
    else:
        errors.append("no count of unconstrained endpoints")
    if "loops" in figures:
        check_count(rows, misses, errors, "combinational loops", figures["loops"][0], None,
                    "combinational loops")
    else:
        errors.append("no count of combinational loops")
    if "parasitics" in figures:
        rows.append(("parasitics", figures["parasitics"][0]))
        if figures["parasitics"][0] != "extracted":
            misses.append("timing on estimated parasitics, not on extraction")
    else:
        errors.append("no statement of the parasitics")

    if "nets" in figures:
        routed, unrouted = (int(value) for value in figures["nets"])
        rows.append(("signal nets routed", f"{routed} of {routed + unrouted}"))
        if unrouted or routed == 0:
            misses.append(f"{unrouted} nets without wire")
            for name, in figures["unrouted"]:
                print(f"  unrouted: {name}")
    else:
        errors.append("no routed-net count")

    # supply grid and supply pins
    types = set()
    for net, kind, shapes, instances, other in figures["supply"]:
        types.add(kind)
        if shapes is None:
            errors.append(f"{kind} grid of {net} not checked")
            rows.append((f"{net} unconnected shapes, instances", "unchecked"))
            continue
        rows.append((f"{net} unconnected shapes, instances", f"{shapes}, {instances}"))
        if int(shapes) or int(instances) or int(other):
            misses.append(f"{net} grid open: {shapes} shapes, {instances} instances and "
                          f"{other} other faults unconnected")
    for kind in ("power", "ground"):
        if kind not in types:
            errors.append(f"no {kind} net checked")
    if "supply_pins" in figures:
        total, count = figures["supply_pins"]
        check_count(rows, misses, errors, "supply pins on no supply net", count, total,
                    "supply pins on no supply net", [n for n, in figures["unpowered"]])
    else:
        errors.append("no count of supply pins")

    if router is not None:
        rows.append(("router violations", str(router)))
        if router:
            misses.append(f"{router} violations left by the router")

    if "drc" in figures:
        final = figures["drc"][0]
        rows.append(("violations on the final layout", final))
        if final == "unchecked":
            errors.append("design rules of the final layout not checked")
        elif int(final):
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
