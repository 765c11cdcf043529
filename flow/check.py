#!/usr/bin/env python3
"""Pass or fail one routed unit from the flow's reports, or print the table."""
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
WORK = ROOT / "build" / "pnr"
SLACKS = ("setup WC", "hold BC", "setup BC", "hold WC")
GAPS = ("constraint gaps WC", "constraint gaps BC")
FIELDS = ("cells", "area", "unrouted") + SLACKS + ("clock spread WC", "clock spread BC") + GAPS


def figures(unit):
    reports = WORK / "reports" / "asap7" / "lpps_layout" / unit
    logs = WORK / "logs" / "asap7" / "lpps_layout" / unit
    found = {}

    text = (reports / "6_lpps.rpt").read_text()
    for field in FIELDS:
        match = re.search(r"^%s (-?[0-9.]+(?:e[-+]?[0-9]+)?)$" % field, text, re.M)
        if not match:
            raise ValueError("6_lpps.rpt has no line '%s'" % field)
        found[field] = float(match.group(1))

    # The router logs its violation count after every pass; the last counts.
    route_log = (logs / "5_2_route.log").read_text()
    counts = re.findall(r"Number of violations = (\d+)", route_log)
    if not counts:
        raise ValueError("5_2_route.log has no violation count")
    found["drc"] = int(counts[-1])

    drc_report = reports / "5_route_drc.rpt"
    if not drc_report.exists():
        raise ValueError("5_route_drc.rpt is missing")

    return found


def equivalence(unit):
    result = WORK / unit / "equiv.result"
    return result.read_text().strip() if result.exists() else "not run"


def verdict(found):
    faults = []
    if found["unrouted"] != 0:
        faults.append("%d nets unrouted" % found["unrouted"])
    if found["drc"] != 0:
        faults.append("%d DRC violations" % found["drc"])
    for gaps in GAPS:
        if found[gaps] != 0:
            faults.append("%d kinds of constraint gap at %s" % (found[gaps], gaps.split()[-1]))
    for slack in SLACKS:
        if found[slack] < 0:
            check, corner = slack.split()
            faults.append("%s %.1f ps at %s" % (check, found[slack], corner))
    return faults


def table(units):
    print("%-20s %9s %11s %10s %10s %10s %10s %10s %10s %6s  %s" % (
        "unit", "cells", "area um2", "setup WC", "hold BC", "setup BC", "hold WC", "spread WC", "spread BC", "DRC",
        "equivalence"))
    for unit in units:
        try:
            found = figures(unit)
        except (OSError, ValueError) as error:
            print("%-20s no result (%s)" % (unit, error))
            continue
        print("%-20s %9d %11.1f %10.1f %10.1f %10.1f %10.1f %10.1f %10.1f %6d  %s" % (
            unit, found["cells"], found["area"], found["setup WC"], found["hold BC"], found["setup BC"],
            found["hold WC"], found["clock spread WC"], found["clock spread BC"], found["drc"], equivalence(unit)))


def main():
    if len(sys.argv) > 1 and sys.argv[1] == "--table":
        table(sys.argv[2:])
        return 0
    if len(sys.argv) != 2:
        print("usage: check.py UNIT | --table UNIT...", file=sys.stderr)
        return 2
    unit = sys.argv[1]
    try:
        found = figures(unit)
    except (OSError, ValueError) as error:
        print("layout: %s FAILED, %s" % (unit, error))
        return 1
    faults = verdict(found)
    if faults:
        print("layout: %s FAILED, %s" % (unit, ", ".join(faults)))
        return 1
    print("layout: %s passed" % unit)
    return 0


if __name__ == "__main__":
    sys.exit(main())
