#!/usr/bin/env python3
"""Unit layout results."""

import argparse
import math
import re
import sys
from pathlib import Path

SIGNOFF_LINE = re.compile(r"^chx_signoff: (?P<body>.*)$")
CORNER_LINE = re.compile(r"^corner (\S+) setup_ps (\S+) hold_ps (\S+)$")
DRC_ITER_LINE = re.compile(r"Number of violations = (\d+)\.?$")
CORNERS = ("WC", "BC")
NO_PATH = 1e20


class ReportError(Exception):
    pass


def read_signoff(path):
    """Parse the corner checks written by signoff.tcl."""
    if not path.is_file():
        raise ReportError(f"missing {path}")
    figures = {"corners": {}}
    done = False
    for line in path.read_text().splitlines():
        match = SIGNOFF_LINE.match(line.strip())
        if not match:
            continue
        body = match.group("body")
        corner = CORNER_LINE.match(body)
        try:
            if corner:
                figures["corners"][corner.group(1)] = (float(corner.group(2)), float(corner.group(3)))
            elif body.startswith("cells "):
                figures["cells"] = int(body.split()[1])
            elif body.startswith("area_um2 "):
                figures["area"] = float(body.split()[1])
            elif body.startswith("unrouted_nets "):
                figures["unrouted"] = int(body.split()[1])
            elif body == "done":
                done = True
            else:
                raise ReportError(f"cannot parse '{line.strip()}' in {path}")
        except (IndexError, ValueError) as error:
            raise ReportError(f"cannot parse '{line.strip()}' in {path}") from error
    if not done:
        raise ReportError(f"{path} stops before the end of the checks")
    for key in ("cells", "area", "unrouted"):
        if key not in figures:
            raise ReportError(f"no {key} figure in {path}")
    for corner in CORNERS:
        if corner not in figures["corners"]:
            raise ReportError(f"no {corner} corner in {path}")
    return figures


def read_drc(route_log, drc_report):
    """Take the router's last violation count and check it against its DRC report."""
    if not route_log.is_file():
        raise ReportError(f"missing {route_log}")
    counts = [int(m.group(1)) for m in map(DRC_ITER_LINE.search, route_log.read_text().splitlines()) if m]
    if not counts:
        raise ReportError(f"no violation count in {route_log}")
    if not drc_report.is_file():
        raise ReportError(f"missing {drc_report}")
    listed = sum(1 for line in drc_report.read_text().splitlines() if line.startswith("violation type:"))
    if listed != counts[-1]:
        raise ReportError(f"{route_log} ends with {counts[-1]} violations but {drc_report} lists {listed}")
    return counts[-1]


def read_status(path):
    """Parse the exit status written by run.sh."""
    if not path.is_file():
        raise ReportError(f"missing {path}")
    fields = path.read_text().split()
    try:
        return int(dict(zip(fields[0::2], fields[1::2]))["status"])
    except (KeyError, ValueError) as error:
        raise ReportError(f"cannot parse {path}") from error


def read_flow_totals(flow_log):
    """Take the flow's own run time and peak memory over every stage, resumed runs included."""
    if not flow_log.is_file():
        raise ReportError(f"missing {flow_log}")
    totals = [line.split() for line in flow_log.read_text().splitlines() if line.startswith("Total ")]
    if not totals:
        raise ReportError(f"no stage totals in {flow_log}")
    try:
        return int(totals[-1][1]), int(totals[-1][2])
    except (IndexError, ValueError) as error:
        raise ReportError(f"cannot parse '{' '.join(totals[-1])}' in {flow_log}") from error


def check_unit(runs, unit):
    """Return the figures of one unit and the misses found in them."""
    base = runs / unit
    logs = base / "logs" / "asap7" / unit / "base"
    reports = base / "reports" / "asap7" / unit / "base"
    status = read_status(base / "run_stats.txt")
    if status != 0:
        raise ReportError(f"the flow stopped with status {status}, see {base / 'flow.log'}")
    figures = read_signoff(logs / "chx_signoff.log")
    figures["drc"] = read_drc(logs / "5_2_route.log", reports / "5_route_drc.rpt")
    seconds, peak_mb = read_flow_totals(base / "flow.log")
    figures["minutes"] = seconds / 60
    figures["peak_gb"] = peak_mb / 1024

    misses = []
    if figures["unrouted"]:
        misses.append(f"{figures['unrouted']} unrouted nets")
    if figures["drc"]:
        misses.append(f"{figures['drc']} router DRC violations")
    for corner, (setup, hold) in figures["corners"].items():
        for kind, slack in (("setup", setup), ("hold", hold)):
            if slack >= NO_PATH:
                misses.append(f"no {kind} path timed at {corner}")
            elif math.copysign(1.0, slack) < 0:
                # A slack printed as -0.0 is a small negative one, not a pass
                misses.append(f"{kind} slack {slack:.1f} ps at {corner}")
    return figures, misses


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--runs", type=Path, default=Path("build/pnr"))
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    header = ("unit", "cells", "area um2", "WC setup", "WC hold", "BC setup", "BC hold", "DRC", "unrouted", "flow min", "peak GB")
    print("pnr: reading reports in", args.runs)
    print("| " + " | ".join(header) + " |")
    failed = []
    for unit in args.units:
        try:
            figures, misses = check_unit(args.runs, unit)
        except ReportError as error:
            print(f"| {unit} | " + " | ".join(["n/a"] * (len(header) - 1)) + " |")
            failed.append(f"{unit}: {error}")
            continue
        wc_setup, wc_hold = figures["corners"]["WC"]
        bc_setup, bc_hold = figures["corners"]["BC"]
        row = (unit, str(figures["cells"]), f"{figures['area']:.1f}", f"{wc_setup:.1f}", f"{wc_hold:.1f}",
               f"{bc_setup:.1f}", f"{bc_hold:.1f}", str(figures["drc"]), str(figures["unrouted"]),
               f"{figures['minutes']:.0f}", f"{figures['peak_gb']:.1f}")
        print("| " + " | ".join(row) + " |")
        failed += [f"{unit}: {miss}" for miss in misses]

    for line in failed:
        print("pnr: FAIL", line)
    print("pnr:", "FAIL" if failed else "PASS", f"({len(args.units)} units, slack in ps)")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
