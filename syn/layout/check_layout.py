#!/usr/bin/env python3
# =============================================================================
# check_layout.py
# Checks the layout reports of every unit
# =============================================================================

import json
import re
import sys
from pathlib import Path

PLATFORM = "ihp-sg13g2"
VARIANT = "base"
CORNERS = ("slow", "fast")
# The timer gives a slack of about 1e30 where no path is constrained
NO_PATH_SLACK = 1.0e6
SLACK_LINE = re.compile(r"^slack (slow|fast)\s+(setup|hold)\s+(-?\d+(?:\.\d+)?)$")
NETS_LINE = re.compile(r"^nets (signal|unrouted) (\d+)$")
OPEN_LINE = re.compile(r"^unrouted \S+$")
SUPPLY_LINE = re.compile(r"^supply (VDD|VSS) (connected|open)$")
SUPPLIES = ("VDD", "VSS")


class LayoutError(Exception):
    pass


def read_metrics(path):
    if not path.is_file():
        raise LayoutError(f"missing {path}")
    try:
        return json.loads(path.read_text())
    except json.JSONDecodeError as error:
        raise LayoutError(f"cannot parse {path}: {error}") from error


def metric(metrics, path, key):
    if key not in metrics:
        raise LayoutError(f"no {key} in {path}")
    return float(metrics[key])


def read_figures(path):
    if not path.is_file():
        raise LayoutError(f"missing {path}")
    slack = {}
    nets = {}
    supplies = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if match := SLACK_LINE.match(line):
            slack[(match[1], match[2])] = float(match[3])
        elif match := NETS_LINE.match(line):
            nets[match[1]] = int(match[2])
        elif match := SUPPLY_LINE.match(line):
            supplies[match[1]] = match[2]
        elif not OPEN_LINE.match(line):
            raise LayoutError(f"{path}:{number}: cannot parse '{line}'")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if (corner, check) not in slack:
                raise LayoutError(f"no {check} slack at the {corner} corner in {path}")
    for kind in ("signal", "unrouted"):
        if kind not in nets:
            raise LayoutError(f"no count of {kind} nets in {path}")
    for net in SUPPLIES:
        if net not in supplies:
            raise LayoutError(f"no check of supply {net} in {path}")
    return slack, nets, supplies


def count_drc_markers(path):
    if not path.is_file():
        raise LayoutError(f"missing {path}")
    return sum(1 for line in path.read_text().splitlines() if line.startswith("violation type"))


def check_unit(work, unit, top):
    base = work / unit
    logs = base / "logs" / PLATFORM / top / VARIANT
    reports = base / "reports" / PLATFORM / top / VARIANT
    results = base / "results" / PLATFORM / top / VARIANT

    for name in ("6_final.v", "6_final.gds", "6_final.def"):
        if not (results / name).is_file():
            raise LayoutError(f"missing {results / name}")

    finish_path = logs / "6_report.json"
    route_path = logs / "5_2_route.json"
    finish = read_metrics(finish_path)
    route = read_metrics(route_path)
    slack, nets, supplies = read_figures(reports / "6_layout_figures.rpt")
    drc = max(
        int(metric(route, route_path, "detailedroute__route__drc_errors")),
        count_drc_markers(reports / "5_route_drc.rpt"),
    )

    row = {
        "unit": unit,
        "cells": int(metric(finish, finish_path, "finish__design__instance__count__stdcell")),
        "macros": int(metric(finish, finish_path, "finish__design__instance__count__macros")),
        "area": metric(finish, finish_path, "finish__design__instance__area"),
        "die": metric(finish, finish_path, "finish__design__die__area"),
        "util": 100.0 * metric(finish, finish_path, "finish__design__instance__utilization"),
        "drc": drc,
        "unrouted": nets["unrouted"],
    }
    for corner in CORNERS:
        for check in ("setup", "hold"):
            row[f"{check}_{corner}"] = slack[(corner, check)]

    faults = []
    if drc:
        faults.append(f"{drc} router DRC violations")
    if nets["unrouted"]:
        faults.append(f"{nets['unrouted']} unrouted nets")
    if nets["signal"] == 0:
        faults.append("no signal nets counted")
    for net in SUPPLIES:
        if supplies[net] != "connected":
            faults.append(f"supply {net} not connected")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if slack[(corner, check)] < 0:
                faults.append(f"negative {check} slack at the {corner} corner")
            elif slack[(corner, check)] > NO_PATH_SLACK:
                faults.append(f"no timed {check} path at the {corner} corner")
    return row, faults


def main():
    if len(sys.argv) < 3:
        print("usage: check_layout.py WORK_DIR UNIT=TOP ..", file=sys.stderr)
        return 2
    work = Path(sys.argv[1])
    units = [argument.partition("=") for argument in sys.argv[2:]]
    width = max(len("Unit"), *(len(unit) for unit, _, _ in units))
    header = (
        f"{'Unit':<{width}} {'Cells':>7} {'Macros':>6} {'Area um2':>11} {'Die mm2':>8} "
        f"{'Util %':>6} {'Setup slow':>10} {'Hold slow':>9} {'Setup fast':>10} "
        f"{'Hold fast':>9} {'DRC':>5} {'Open':>5}  Result"
    )
    lines = [header, "-" * len(header)]
    failed = False
    for unit, _, top in units:
        try:
            row, faults = check_unit(work, unit, top)
        except LayoutError as error:
            lines.append(f"{unit:<{width}}  FAIL: {error}")
            failed = True
            continue
        result = "pass" if not faults else "FAIL: " + ", ".join(faults)
        failed |= bool(faults)
        lines.append(
            f"{row['unit']:<{width}} {row['cells']:>7} {row['macros']:>6} {row['area']:>11.0f} "
            f"{row['die'] / 1e6:>8.3f} {row['util']:>6.1f} {row['setup_slow']:>10.3f} "
            f"{row['hold_slow']:>9.3f} {row['setup_fast']:>10.3f} {row['hold_fast']:>9.3f} "
            f"{row['drc']:>5} {row['unrouted']:>5}  {result}"
        )
    text = "\n".join(lines)
    print(text)
    (work / "summary.txt").write_text(text + "\n")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
