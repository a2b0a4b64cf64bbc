#!/usr/bin/env python3
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
DRC_LINE = re.compile(r"^(violation type: .+|\s+srcs: .*|\s+comment: .*|\s+bbox = .+|\s*)$")
SLACK_LINE = re.compile(r"^slack (\w+) (setup|hold) (-?\d+\.\d+) (-?\d+\.\d+)$")
UNROUTED_LINE = re.compile(r"^unrouted (\d+)$")
METRICS = {
    "cells": "finish__design__instance__count__stdcell",
    "macros": "finish__design__instance__count__macros",
    "area": "finish__design__instance__area",
}


def read_lines(path, errors):
    if not path.is_file():
        errors.append(f"missing {path}")
        return []
    return path.read_text().splitlines()


def check_unit(root, unit):
    errors = []
    reports = root / unit / "reports" / "asap7" / unit / "base"
    logs = root / unit / "logs" / "asap7" / unit / "base"
    row = {"unit": unit}

    # router violations
    drc_file = reports / "5_route_drc.rpt"
    drc = 0 if drc_file.is_file() else None
    for line in read_lines(drc_file, errors):
        if not DRC_LINE.match(line):
            errors.append(f"unparsed drc line: {line}")
        elif line.startswith("violation type:"):
            drc += 1
    row["drc"] = drc
    if drc:
        errors.append(f"{drc} router DRC violations")

    # slack per corner and unrouted nets
    slack = {}
    unrouted = None
    for line in read_lines(reports / "7_corners.rpt", errors):
        match = SLACK_LINE.match(line)
        if match:
            slack[(match[1], match[2])] = (float(match[3]), float(match[4]))
            continue
        match = UNROUTED_LINE.match(line)
        if match:
            unrouted = int(match[1])
            continue
        errors.append(f"unparsed corner line: {line}")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slack:
                errors.append(f"no {check} slack at {corner}")
                continue
            worst, total = slack[(corner, check)]
            row[f"{corner} {check}"] = f"{worst:.1f} / {total:.1f}"
            if worst < 0:
                errors.append(f"{check} slack {worst:.1f} ps at {corner}")
    if unrouted is None:
        errors.append("no unrouted net count")
    elif unrouted:
        errors.append(f"{unrouted} unrouted nets")
    row["unrouted"] = unrouted

    # size
    metrics_file = logs / "6_report.json"
    metrics = json.loads(metrics_file.read_text()) if metrics_file.is_file() else {}
    if not metrics:
        errors.append(f"missing {metrics_file}")
    for name, key in METRICS.items():
        if metrics and key not in metrics:
            errors.append(f"no {key} in {metrics_file}")
        row[name] = metrics.get(key)

    return row, errors


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: pnr_check.py BUILD_DIR UNIT...")
    root = Path(sys.argv[1])
    passed = failed = 0
    for unit in sys.argv[2:]:
        row, errors = check_unit(root, unit)
        print(" ".join(f"{key}={value}" for key, value in row.items()))
        for error in errors:
            print(f"  FAIL {unit}: {error}")
        if errors:
            failed += 1
        else:
            passed += 1
    print(f"pnr: {passed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
