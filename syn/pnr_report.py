#!/usr/bin/env python3
# Layout summary from the flow's reports of each unit

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CORNER_LINE = re.compile(r"^corner (\w+) (setup|hold) wns (-?[\d.]+) tns (-?[\d.]+)$")
NETS_LINE = re.compile(r"^nets signal (\d+) unrouted (\d+)$")
CELLS_LINE = re.compile(r"^\s*(\d+)\s+[\d.Ee+-]+\s+cells$")


class ReportError(Exception):
    pass


def read_json(path):
    if not path.exists():
        raise ReportError(f"{path} is missing")
    return json.loads(path.read_text())


def metric(metrics, key, path):
    if key not in metrics:
        raise ReportError(f"{path} has no {key}")
    return metrics[key]


def synth_cells(path):
    """Return the cell count of the synthesized netlist."""
    if not path.exists():
        raise ReportError(f"{path} is missing")
    for line in path.read_text().splitlines():
        match = CELLS_LINE.match(line)
        if match:
            return int(match.group(1))
    raise ReportError(f"{path} has no cell count")


def corner_figures(path):
    """Return the slack table and net counts of the corner report, failing on an unparsed line."""
    if not path.exists():
        raise ReportError(f"{path} is missing")
    slack = {}
    nets = None
    for line in path.read_text().splitlines():
        corner = CORNER_LINE.match(line)
        count = NETS_LINE.match(line)
        if corner:
            slack[corner.group(1), corner.group(2)] = (float(corner.group(3)), float(corner.group(4)))
        elif count:
            nets = (int(count.group(1)), int(count.group(2)))
        else:
            raise ReportError(f"{path}: unparsed line {line!r}")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if (corner, check) not in slack:
                raise ReportError(f"{path} has no {check} figure for corner {corner}")
    if nets is None:
        raise ReportError(f"{path} has no net count")
    return slack, nets


def unit_figures(build, unit):
    name = f"{unit}_small"
    logs = build / "logs" / "asap7" / name / "base"
    reports = build / "reports" / "asap7" / name / "base"
    route = read_json(logs / "5_2_route.json")
    finish = read_json(logs / "6_report.json")
    slack, nets = corner_figures(reports / "coa_corners.rpt")
    return {
        "unit": unit,
        "synth": synth_cells(reports / "synth_stat.txt"),
        "cells": metric(finish, "finish__design__instance__count__stdcell", logs / "6_report.json"),
        "macros": metric(finish, "finish__design__instance__count__macros", logs / "6_report.json"),
        "area": metric(finish, "finish__design__instance__area", logs / "6_report.json"),
        "drc": metric(route, "detailedroute__route__drc_errors", logs / "5_2_route.json"),
        "nets": nets,
        "slack": slack,
    }


def main():
    build = Path(sys.argv[1])
    units = sys.argv[2:]
    if not units:
        sys.exit("pnr: no unit named")

    # Print one row per unit and corner
    print(f"{'unit':20} {'synth':>7} {'cells':>7} {'macros':>6} {'area um2':>9} {'drc':>4} {'unrouted':>8}"
          f" {'corner':>6} {'setup wns':>9} {'setup tns':>9} {'hold wns':>8} {'hold tns':>8}")
    failures = []
    for unit in units:
        try:
            row = unit_figures(build, unit)
        except (ReportError, ValueError) as error:
            print(f"{unit:20} report error: {error}")
            failures.append(unit)
            continue
        for corner in CORNERS:
            setup_wns, setup_tns = row["slack"][corner, "setup"]
            hold_wns, hold_tns = row["slack"][corner, "hold"]
            print(f"{unit:20} {row['synth']:7d} {row['cells']:7d} {row['macros']:6d} {row['area']:9.1f}"
                  f" {row['drc']:4d} {row['nets'][1]:8d} {corner:>6} {setup_wns:9.1f} {setup_tns:9.1f}"
                  f" {hold_wns:8.1f} {hold_tns:8.1f}")
            if setup_wns < 0 or hold_wns < 0:
                failures.append(f"{unit} {corner}")
        if row["drc"] != 0 or row["nets"][1] != 0:
            failures.append(f"{unit} routing")

    # Fail on any missing report, negative slack, DRC violation or unrouted net
    if failures:
        sys.exit(f"pnr: failed: {', '.join(failures)}")
    print(f"pnr: {len(units)} units routed with no DRC violation and no negative slack at {', '.join(CORNERS)}")


if __name__ == "__main__":
    main()
