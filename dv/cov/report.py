#!/usr/bin/env python3
import argparse
import collections
import fnmatch
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
RTL_FILE = re.compile(r"rtl/[^/]+\.sv")
COVER_LABEL = re.compile(r"^\s*(c_\w+)\s*:\s*$")
KINDS = ("ifndef", "function", "statement")


# a failed or crashed run writes no data, and counts as a failure
def merge(runs, merged, annotate, failures):
    files = []
    for folder in runs:
        path = os.path.join(folder, "coverage.dat")
        if os.path.isfile(path):
            files.append(path)
        else:
            failures.append(f"{folder} holds no coverage data")
    if not files:
        sys.exit("error: no coverage data to merge")
    subprocess.run(["verilator_coverage", "--write", merged] + files, check=True)
    # the data names sources relative to the repository
    if annotate:
        subprocess.run(["verilator_coverage", "--annotate", os.path.abspath(annotate), "--annotate-points",
                        os.path.abspath(merged)], check=True, stdout=subprocess.DEVNULL, cwd=ROOT)


def read_points(merged):
    points = []
    with open(merged, encoding="latin-1") as handle:
        for number, text in enumerate(handle, 1):
            if text.startswith("#") or not text.strip():
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)\s*", text)
            if not match:
                sys.exit(f"error: {merged}:{number}: unparsed line")
            fields = dict(part.split("\x02", 1) for part in match.group(1).split("\x01") if part)
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points


def read_exclusions(path):
    rules = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            left, _, reason = text.partition(" :: ")
            parts = left.split(None, 2)
            if len(parts) != 3 or parts[0] not in KINDS or not reason.strip():
                sys.exit(f"error: {path}:{number}: expected 'kind file selector :: reason'")
            rules.append({"kind": parts[0], "files": parts[1], "selector": parts[2],
                          "reason": reason.strip(), "where": f"{path}:{number}", "used": 0})
    return rules


def excluded_lines(rule, source):
    lines = set()
    kind, selector = rule["kind"], rule["selector"]
    if kind == "ifndef":
        depth = 0
        for number, text in enumerate(source, 1):
            stripped = text.strip()
            if depth:
                lines.add(number)
                if stripped.startswith(("`ifdef", "`ifndef")):
                    depth += 1
                elif stripped.startswith("`endif"):
                    depth -= 1
            elif stripped.startswith("`ifndef") and stripped.split()[1:2] == [selector]:
                depth = 1
                lines.add(number)
    elif kind == "statement":
        # a statement that starts on a line holding the selector, through the end of its begin block.
        # an end before the selector on that line closes an outer block.
        depth = 0
        for number, text in enumerate(source, 1):
            code = text.split("//")[0]
            if not depth and selector in code:
                lines.add(number)
                depth = len(re.findall(r"\bbegin\b", code[code.index(selector):]))
            elif depth:
                lines.add(number)
                depth += len(re.findall(r"\bbegin\b", code)) - len(re.findall(r"\bend\b", code))
    else:
        inside = False
        for number, text in enumerate(source, 1):
            if re.search(rf"\bfunction\b.*\b{re.escape(selector)}\s*\(", text):
                inside = True
            if inside:
                lines.add(number)
                if re.search(r"\bendfunction\b", text):
                    inside = False
    return lines


def main():
    parser = argparse.ArgumentParser(description="merge coverage data and check the targets")
    parser.add_argument("--runs", nargs="+", required=True, help="run folders holding coverage.dat")
    parser.add_argument("--merged", required=True)
    parser.add_argument("--annotate")
    parser.add_argument("--exclusions", nargs="+", default=[os.path.join(ROOT, "dv", "cov", "exclusions.txt")])
    parser.add_argument("--covers", default=os.path.join(ROOT, "dv", "cov", "shm_cover.sv"))
    parser.add_argument("--file-list", help="count only the rtl files of this file list")
    parser.add_argument("--target", type=float, default=90.0)
    args = parser.parse_args()

    failures = []
    merge(args.runs, args.merged, args.annotate, failures)
    points = read_points(args.merged)
    rules = [rule for path in args.exclusions for rule in read_exclusions(path)]
    counted = None
    if args.file_list:
        with open(args.file_list) as handle:
            counted = {line.strip() for line in handle if line.strip()}

    # merge instances of one source point
    code = collections.defaultdict(int)
    covers = collections.defaultdict(int)
    for point in points:
        if point.get("t") == "user" and point["f"].endswith(os.path.basename(args.covers)):
            covers[point["o"]] += point["count"]
        elif not RTL_FILE.fullmatch(point["f"]) or (counted is not None and point["f"] not in counted):
            continue
        elif point.get("t") in ("line", "branch"):
            key = (point["f"], int(point["l"]), point.get("n", ""), point["t"], point.get("o", ""))
            code[key] += point["count"]
        else:
            sys.exit(f"error: point of unexpected type {point.get('t')} in {point['f']}")

    # exclusions
    skip = {}
    for name in sorted({key[0] for key in code}):
        with open(os.path.join(ROOT, name)) as handle:
            source = handle.read().splitlines()
        for rule in rules:
            if fnmatch.fnmatch(name, rule["files"]):
                for line in excluded_lines(rule, source):
                    skip.setdefault((name, line), rule)

    table = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0], "excluded": 0})
    missed = []
    for key, count in sorted(code.items()):
        name, line, _, kind, comment = key
        rule = skip.get((name, line))
        if rule:
            rule["used"] += 1
            table[name]["excluded"] += 1
            continue
        table[name][kind][0] += count > 0
        table[name][kind][1] += 1
        if count == 0:
            missed.append(f"{name}:{line} {kind} {comment}")

    for rule in rules:
        if not rule["used"]:
            failures.append(f"exclusion {rule['where']} matches no coverage point")

    def percent(pair):
        return 100.0 * pair[0] / pair[1] if pair[1] else 100.0

    width = max([24] + [len(name) for name in table])
    if args.file_list:
        print(f"counted: the rtl files of {args.file_list}, shared modules included\n")
    print(f"{'file':{width}} {'line points':>16} {'branch points':>16} {'excluded':>9}")
    total = {"line": [0, 0], "branch": [0, 0], "excluded": 0}
    for name in sorted(table):
        row = table[name]
        for kind in ("line", "branch"):
            total[kind][0] += row[kind][0]
            total[kind][1] += row[kind][1]
        total["excluded"] += row["excluded"]
        print(f"{name:{width}} {row['line'][0]:5}/{row['line'][1]:<4} {percent(row['line']):5.1f}%"
              f" {row['branch'][0]:5}/{row['branch'][1]:<4} {percent(row['branch']):5.1f}%"
              f" {row['excluded']:9}")
    print(f"{'total':{width}} {total['line'][0]:5}/{total['line'][1]:<4} {percent(total['line']):5.1f}%"
          f" {total['branch'][0]:5}/{total['branch'][1]:<4} {percent(total['branch']):5.1f}%"
          f" {total['excluded']:9}")
    for kind in ("line", "branch"):
        if percent(total[kind]) < args.target:
            failures.append(f"{kind} coverage {percent(total[kind]):.1f}% is under {args.target}%")

    print("\nmissed points")
    for text in missed:
        print(f"  {text}")

    # cover points, in source order
    with open(args.covers) as handle:
        labels = [m.group(1) for m in map(COVER_LABEL.match, handle) if m]
    width = max([28] + [len(label) for label in labels])
    print(f"\n{'cover point':{width}} {'hits':>10}")
    for label in labels:
        print(f"{label:{width}} {covers.get(label, 0):10}")
        if label not in covers:
            failures.append(f"cover point {label} is not in the coverage data")
        elif covers[label] == 0:
            failures.append(f"cover point {label} is not hit")

    for text in failures:
        print(f"failed: {text}")
    print("coverage " + ("failed" if failures else "passed"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
