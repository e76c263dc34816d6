#!/usr/bin/env python3
"""Sign-off summary of the unit layouts: one line per unit, exit 1 on any fault."""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")

SLACK = re.compile(r"slack (\w+) (setup|hold) worst (-?[\d.]+) total (-?[\d.]+)$")
CELLS = re.compile(r"cells (\d+)$")
NETS = re.compile(r"nets (\d+) unrouted (\d+)$")
LAYOUT = re.compile(r"layout (\d+) s exit (\d+)$")
EQUIVALENCE = re.compile(r"equivalence ([a-z ]+) exit (\d+)(?: (\d+) s)?$")
DRC_ITEM = re.compile(r"\s*(violation type:|srcs:|congestion information:|bbox = |comment:)")
ROUTER_COUNT = re.compile(r"\[INFO DRT-0199\]\s+Number of violations = (\d+)\.")


class Fault(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise Fault(f"missing {path}")
    return [line.rstrip() for line in path.read_text().splitlines() if line.strip()]


def read_signoff(path):
    figures = {}
    for line in read_lines(path):
        if match := SLACK.match(line):
            corner, check, worst, total = match.groups()
            figures[(corner, check)] = (float(worst), float(total))
        elif match := CELLS.match(line):
            figures["cells"] = int(match.group(1))
        elif match := NETS.match(line):
            figures["nets"] = int(match.group(1))
            figures["unrouted"] = int(match.group(2))
        else:
            raise Fault(f"unparsed line in {path}: {line!r}")
    wanted = [(corner, check) for corner in CORNERS for check in CHECKS] + ["cells", "nets"]
    missing = [str(key) for key in wanted if key not in figures]
    if missing:
        raise Fault(f"{path} lacks {', '.join(missing)}")
    return figures


# The router lists each violation it leaves, in four or five lines
def count_drc(path):
    count = 0
    for line in read_lines(path):
        if not DRC_ITEM.match(line):
            raise Fault(f"unparsed line in {path}: {line!r}")
        if "violation type:" in line:
            count += 1
    return count


# The router's own count after its last iteration has to agree with the list
def count_router_drc(log):
    counts = ROUTER_COUNT.findall(log.read_text()) if log.is_file() else []
    if not counts:
        raise Fault(f"no violation count in {log}")
    return int(counts[-1])


def read_status(path, pattern):
    lines = read_lines(path)
    if len(lines) != 1 or not (match := pattern.match(lines[0])):
        raise Fault(f"unparsed {path}: {lines!r}")
    return match.groups()


# A part built with a parameter is named module@NAME=value
def check_unit(build, unit):
    module = unit.split("@")[0]
    folder = build / unit.replace("@", "_").replace("=", "")
    reports = folder / "flow" / "reports" / "asap7" / module / "base"
    faults = []

    seconds, status = read_status(folder / "layout.status", LAYOUT)
    wall = int(seconds)
    if status != "0":
        faults.append(f"layout exit {status}")
    figures = read_signoff(reports / "6_signoff.rpt")
    drc = count_drc(reports / "5_route_drc.rpt")
    logs = folder / "flow" / "logs" / "asap7" / module / "base"
    router_drc = count_router_drc(logs / "5_2_route.log")
    if router_drc != drc:
        faults.append(f"router counted {router_drc} violations, its list {drc}")
        drc = max(drc, router_drc)
    verdict, eq_status, eq_seconds = read_status(folder / "eq" / "status", EQUIVALENCE)
    wall += int(eq_seconds or 0)
    # Values that the RTL leaves open; the job compares them strictly either way
    x_path = folder / "eq" / "x_findings.txt"
    if not x_path.is_file():
        raise Fault(f"missing {x_path}")
    open_values = len([line for line in x_path.read_text().splitlines() if line.strip()])

    for corner in CORNERS:
        for check in CHECKS:
            worst, total = figures[(corner, check)]
            if worst < 0 or total < 0:
                faults.append(f"{check} {worst:.1f} ps at {corner}")
    if figures["unrouted"]:
        faults.append(f"{figures['unrouted']} unrouted nets")
    if drc:
        faults.append(f"{drc} DRC violations")
    if eq_status != "0":
        faults.append(f"equivalence {verdict}")

    slacks = "  ".join(
        f"{corner} setup {figures[(corner, 'setup')][0]:7.1f} hold {figures[(corner, 'hold')][0]:6.1f}"
        for corner in CORNERS
    )
    line = (
        f"{unit:22s} cells {figures['cells']:6d}  {slacks} ps  DRC {drc}  "
        f"unrouted {figures['unrouted']}  equivalence {verdict}  x findings {open_values}  "
        f"wall {wall} s"
    )
    return line, faults


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", type=Path, required=True)
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    failed = 0
    for unit in args.units:
        try:
            line, faults = check_unit(args.build, unit)
        except Fault as fault:
            line, faults = f"{unit:22s} no figures", [str(fault)]
        except (OSError, ValueError) as error:
            line, faults = f"{unit:22s} no figures", [f"unreadable report: {error}"]
        if faults:
            failed += 1
            print(f"FAIL {line}  ({'; '.join(faults)})")
        else:
            print(f"PASS {line}")
    print(f"pnr: {len(args.units) - failed} of {len(args.units)} units pass")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
