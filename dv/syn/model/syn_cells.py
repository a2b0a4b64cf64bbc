#!/usr/bin/env python3
import argparse
import glob
import json
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(os.path.dirname(HERE)))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(ROOT, "dv"))

import syn_scenarios  # noqa: E402
import syn_review  # noqa: E402,F401
import syn_edges  # noqa: E402,F401
import syn_kills  # noqa: E402,F401
import syn_closure  # noqa: E402,F401
from syn_params import (  # noqa: E402
    ROW_NAMES, COL_NAMES, REASONS, MODE_PROTECT, ROW_NONE, ROW_IN_ACK, ROW_OUT_OTHER, unpack_verdict,
)

# the cells of the state table, each with the outcomes that the specification separates
COLUMNS = ("no live entry", "OPENING", "OPEN", "PASSTHRU", "CLOSING", "CLOSING by RST")


def cell_of(item):
    """Row, column and outcome of one header, as the state table names them."""
    verdict = unpack_verdict(item.verdict)
    info = item.info
    if verdict["row"] == ROW_NONE:
        return None
    column = COL_NAMES[verdict["column"]]
    if item.outcome.by_rst:
        column = "CLOSING by RST"
    mode = "protect" if info.mode == MODE_PROTECT else "bypass or learn"
    if verdict["row"] == ROW_OUT_OTHER and info.learning:
        mode = "learning"
    reason = REASONS[verdict["reason"]]
    if verdict["row"] == ROW_IN_ACK and reason == "opening" and info.mode == MODE_PROTECT:
        reason = "opening (cookie failed)"
    return ROW_NAMES[verdict["row"]], column, mode, reason


def scenario_cells(folder, only=()):
    out = {}
    for path in sorted(glob.glob(os.path.join(folder, "*.json"))):
        with open(path) as handle:
            case = json.load(handle)
        if only and case["name"] not in only:
            continue
        _, _, result = syn_scenarios.build(case)
        cells = set()
        for _, item in result.verdict_items:
            cell = cell_of(item)
            if cell is not None:
                cells.add(cell)
        out[case["name"]] = cells
    return out


def main():
    parser = argparse.ArgumentParser(description="state table cells reached by each proxy scenario")
    parser.add_argument("--cases", default=os.path.join(ROOT, "dv", "tests", "cases", "syn"))
    parser.add_argument("--only", nargs="*", default=[])
    args = parser.parse_args()
    found = scenario_cells(args.cases, args.only)
    by_cell = {}
    for name, cells in found.items():
        for cell in cells:
            by_cell.setdefault(cell, []).append(name)
    for cell in sorted(by_cell, key=lambda cell: (ROW_NAMES.index(cell[0]), COLUMNS.index(cell[1]), cell[2], cell[3])):
        print(" | ".join(cell), "|", ", ".join(by_cell[cell]))
    return 0


if __name__ == "__main__":
    sys.exit(main())
