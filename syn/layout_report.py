#!/usr/bin/env python3
"""Table of the layout results of the leaves, from the flow's reports."""

import json
import re
import sys
from pathlib import Path

CORNER = re.compile(r"^(\w+) setup_ws (\S+) setup_tns (\S+) hold_ws (\S+) hold_tns (\S+)$")
NETS = re.compile(r"^nets (\d+) unrouted (\d+)$")
COLUMNS = ["leaf", "cells", "area (um2)", "util", "WC setup ws (ps)", "WC setup tns (ps)",
           "BC hold ws (ps)", "WC hold ws", "BC setup ws", "DRC", "routed", "result"]


def metric(path, key):
    if not path.is_file():
        raise ValueError(f"missing {path.name}")
    data = json.loads(path.read_text())
    if key not in data:
        raise ValueError(f"no {key} in {path.name}")
    return data[key]


def corners(path):
    if not path.is_file():
        raise ValueError(f"missing {path.name}")
    slack, nets = {}, None
    for line in path.read_text().splitlines():
        if match := CORNER.match(line):
            slack[match.group(1)] = [float(value) for value in match.groups()[1:]]
        elif match := NETS.match(line):
            nets = int(match.group(1)), int(match.group(2))
        else:
            raise ValueError(f"unparsed line in {path.name}: {line}")
    if set(slack) != {"WC", "BC"} or nets is None:
        raise ValueError(f"{path.name} lacks a corner or the net count")
    return slack, nets


def leaf_row(work, leaf):
    logs = work / "logs/asap7" / leaf / "base"
    reports = work / "reports/asap7" / leaf / "base"
    cells = metric(logs / "6_report.json", "finish__design__instance__count__stdcell")
    area = metric(logs / "6_report.json", "finish__design__instance__area")
    util = metric(logs / "6_report.json", "finish__design__instance__utilization")
    drc = metric(logs / "5_2_route.json", "detailedroute__route__drc_errors")
    slack, (nets, unrouted) = corners(reports / "6_corners.rpt")
    wc_setup, wc_tns, wc_hold, _ = slack["WC"]
    bc_setup, _, bc_hold, _ = slack["BC"]
    met = min(wc_setup, wc_hold, bc_setup, bc_hold) >= 0 and drc == 0 and unrouted == 0
    return [leaf, f"{cells:,}", f"{area:,.0f}", f"{util:.2f}", f"{wc_setup:.1f}", f"{wc_tns:.1f}",
            f"{bc_hold:.1f}", f"{wc_hold:.1f}", f"{bc_setup:.1f}", str(drc),
            f"{nets - unrouted}/{nets}", "met" if met else "MISSED"]


def main():
    work = Path(sys.argv[1])
    rows, failed = [], 0
    for leaf in sys.argv[2:]:
        try:
            row = leaf_row(work, leaf)
        except (ValueError, json.JSONDecodeError) as error:
            row = [leaf] + [""] * (len(COLUMNS) - 2) + [f"FAILED: {error}"]
        failed += row[-1] != "met"
        rows.append(row)
    widths = [max(len(str(row[i])) for row in rows + [COLUMNS]) for i in range(len(COLUMNS))]
    for row in [COLUMNS] + rows:
        print(" | ".join(str(cell).ljust(width) for cell, width in zip(row, widths)))
    sys.exit(1 if failed or not rows else 0)


if __name__ == "__main__":
    main()
