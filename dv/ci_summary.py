#!/usr/bin/env python3
"""Summarize the stages of make ci from the status files and logs that each stage left."""
import argparse
import pathlib
import re
import sys

COUNT = re.compile(r"^(\d+) passed, (\d+) failed$")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True)
    parser.add_argument("--seconds", type=int, required=True)
    parser.add_argument("--cores", type=int, required=True)
    parser.add_argument("stages", nargs="+")
    args = parser.parse_args()
    folder = pathlib.Path(args.dir)

    # a stage's count is the last count line of its log, and a stage without one counts as one check
    passed = failed = processor = 0
    lines = ["stage        status  wall time  processor time  checks"]
    for stage in args.stages:
        status_file = folder / f"{stage}.status"
        fields = status_file.read_text().split() if status_file.exists() else ["FAIL", stage, "0", "0"]
        status, seconds, cpu = fields[0], int(fields[2]), int(fields[3])
        processor += cpu
        log = folder / f"{stage}.log"
        counts = [COUNT.match(line) for line in log.read_text(errors="replace").splitlines()] if log.exists() else []
        counts = [match for match in counts if match]
        if counts:
            stage_passed, stage_failed = int(counts[-1].group(1)), int(counts[-1].group(2))
        else:
            stage_passed, stage_failed = int(status == "PASS"), int(status != "PASS")

        # a failed stage whose count shows no failure failed after its runs, for example on a coverage target
        if status != "PASS" and stage_failed == 0:
            stage_failed = 1
        if not status_file.exists():
            status = "NOT RUN"
        passed += stage_passed
        failed += stage_failed
        lines.append(f"{stage:<12} {status:<7} {seconds:>7} s {cpu:>12} s    {stage_passed} passed, {stage_failed} failed")
    lines.append(f"make ci took {args.seconds} s on {args.cores} cores, {processor} s of processor time")
    lines.append(f"{passed} passed, {failed} failed")
    print("\n".join(lines))
    (folder / "summary.txt").write_text("\n".join(lines) + "\n")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
