#!/usr/bin/env python3
"""Apply each row of the mutant table to a copy of the tree and run its test."""
import argparse
import csv
import os
import pathlib
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))

import jobserver  # noqa: E402

PARTS = ("rtl", "dv", "syn", "formal", "Makefile")

# mutant builds keep one C++ file per module and stable names, so that ccache reuses the objects of
# every module the row leaves alone. inlining and the DFG pass would spread one edit over the top.
SPLIT = "-fno-inline -fno-dfg --output-groups 0 --output-split 5000 --output-split-cfuncs 5000"
TB_FLAGS = ["TB_CFLAGS=-O1", "TB_VLT_JOBS=2", f"VLT_FLAGS={SPLIT}"]
UNIT_FLAGS = ["UNIT_CFLAGS=-O1", f"VLT_FLAGS={SPLIT}"]
UNIT_RUNS = {"ram": ["ram"], "sketch": ["sketch_full", "sketch_formal"], "bl": ["bl_full", "bl_formal"],
             "vol_cms": ["vol_cms_full", "vol_cms_formal"], "vol_pol": ["vol_pol_full", "vol_pol_formal"]}

# table, waivers and work folder of each block
BLOCKS = {
    "scan": ("dv/mutants/mutants.tsv", "dv/mutants/waivers.txt", "dv/mutants/known_survivors.txt", "build/mutants"),
    "meter": ("dv/vol/mutants.tsv", "dv/vol/mutant_waivers.txt", "dv/vol/known_survivors.txt", "build/vol_mutants"),
}


def load(table):
    lines = [line for line in table.read_text().splitlines() if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def apply(row, tree):
    path = tree / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    start = int(row["line"]) - 1
    # the line is found by its text, nearest to its drawn number
    order = sorted(range(len(lines)), key=lambda i: abs(i - start))
    for index in order:
        if lines[index].split() == row["old"].split():
            indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
            lines[index] = indent + row["new"] + "\n"
            path.write_text("".join(lines))
            return True
    return False


# a command past its hour returns None, which is no kill
def run(command, cwd, log):
    with open(log, "w") as handle:
        try:
            return subprocess.run(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT, timeout=3600).returncode
        except subprocess.TimeoutExpired:
            return None


def unit_run(tree, name, unit):
    target = f"vol-unit-{unit}" if name.startswith("vol_") else f"unit-{unit}"
    if run(["make", "BUILD=build", *UNIT_FLAGS, target], tree, tree / f"unit_{unit}.log") is None:
        return "timed out"
    result_file = tree / "build" / "unit" / unit / "result.txt"
    if not result_file.exists():
        return "not run"
    result = result_file.read_text()
    if "build error" in result:
        return "does not build"
    if result.startswith("FAIL"):
        return "killed"
    return "survived"


# runner and testbenches of a top-level test
def top_runs(name):
    if name == "vol":
        return ["dv/vol/run_tests.py", "--jobs", "1"], "build/vol_tb_formal/Vtb_top", "build/vol_tb/Vtb_top"
    return ["dv/run_tests.py", "--jobs", "2"], "build/tb_formal/Vtb_top", "build/tb/Vtb_top"


# the unmutated tree builds every testbench the rows use, which fills the cache, and its unit runs must
# pass, because a row could not fail a unit run that fails without it
def warm(rows, base, work, jobs):
    steps = []
    for kind, name in sorted({tuple(row["test"].split(":")) for row in rows}):
        if kind == "unit":
            steps += [("unit", name, unit) for unit in UNIT_RUNS[name]]
        else:
            steps += [("top", name, testbench) for testbench in top_runs(name)[1:]]

    def step(entry):
        kind, name, item = entry
        if kind == "unit":
            outcome = unit_run(base, name, item)
            return f"unit {item}: {outcome}" if outcome != "survived" else ""
        code = run(["make", "BUILD=build", *TB_FLAGS, item], base, work / f"warm_{pathlib.Path(item).parent.name}.log")
        return f"{item}: exit {code}" if code != 0 else ""
    return [problem for problem in jobserver.run_all(step, steps, jobs) if problem]


def judge(row, work, stimulus, waived):
    tree = work / row["id"]
    if tree.exists():
        shutil.rmtree(tree)
    tree.mkdir(parents=True)
    for part in PARTS:
        source = work / "base" / part
        if source.is_dir():
            shutil.copytree(source, tree / part)
        else:
            shutil.copy(source, tree / part)
    if not apply(row, tree):
        return "line gone"

    kind, name = row["test"].split(":")
    if kind == "unit":
        for unit in UNIT_RUNS[name]:
            outcome = unit_run(tree, name, unit)
            if outcome != "survived":
                return outcome
        return "survived"

    runner, formal_tb, full_tb = top_runs(name)

    def build(target, log):
        code = run(["make", "BUILD=build", *TB_FLAGS, target], tree, tree / log)
        return {0: "", None: "timed out"}.get(code, "does not build")

    def test(options, log):
        code = run([sys.executable, *runner, *options, "--stimulus", str(stimulus)], tree, tree / log)
        if "no stimulus" in (tree / log).read_text():
            return "not run"
        return {0: "survived", 3: "timed out", None: "timed out"}.get(code, "killed")

    # the formal-size scenarios kill most rows within seconds, so the full-size testbench is built
    # only for a row that they miss. a waived row is expected to survive, so it runs every scenario.
    problem = build(formal_tb, "build_formal.log")
    if problem:
        return problem
    if not waived:
        outcome = test(["--first-failure", "--profile", "formal"], "tests_formal.log")
        if outcome == "killed":
            return outcome
    problem = build(full_tb, "build.log")
    if problem:
        return problem
    return test([] if waived else ["--first-failure"], "tests.log")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--block", choices=sorted(BLOCKS), default="scan")
    parser.add_argument("--table")
    parser.add_argument("--waivers")
    parser.add_argument("--work")
    parser.add_argument("--only", nargs="*", default=[])
    parser.add_argument("--jobs", type=int, default=3)
    args = parser.parse_args()
    table, waiver_file, known_file, work = (ROOT / path for path in BLOCKS[args.block])

    rows = [row for row in load(pathlib.Path(args.table or table)) if not args.only or row["id"] in args.only]
    # every row runs in its own copy, so the work folder must not be relative to it
    work = pathlib.Path(args.work or work).resolve()

    # a survivor shown to be equivalent may be waived, at most two
    waivers = {}
    for line in pathlib.Path(args.waivers or waiver_file).read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            name, reason = line.split(None, 1)
            waivers[name] = reason
    if len(waivers) > 2:
        print(f"{len(waivers)} waivers listed, at most two are allowed")
        return 1

    # a survivor beyond the waivers stays in the table as a known issue. it still runs every
    # scenario, and it is counted apart from the killed and the waived rows.
    known = {}
    for line in known_file.read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            name, reason = line.split(None, 1)
            known[name] = reason
    if set(known) & set(waivers):
        print("a row is listed both as waived and as a known survivor")
        return 1

    # every mutant starts from the committed tree, not from edits in progress
    base = work / "base"
    if base.exists():
        shutil.rmtree(base)
    base.mkdir(parents=True)
    os.environ.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
    os.environ.setdefault("CCACHE_BASEDIR", str(ROOT))
    archive = subprocess.run(["git", "archive", "HEAD", *PARTS], cwd=ROOT,
                             capture_output=True, check=True).stdout
    subprocess.run(["tar", "-x", "-C", str(base)], input=archive, check=True)

    # the scenarios do not depend on the RTL, so they are generated once for every mutant
    started = time.time()
    stimulus = work / "stimulus"
    if stimulus.exists():
        shutil.rmtree(stimulus)
    top_tests = {row["test"] for row in rows if row["test"].startswith("top:")}
    if top_tests:
        if len(top_tests) > 1:
            print(f"one table holds top-level tests of two blocks: {', '.join(sorted(top_tests))}")
            return 1
        generate = ["dv/vol/run_tests.py", "--jobs", str(args.jobs)] if top_tests == {"top:vol"} else ["dv/run_tests.py"]
        code = run([sys.executable, *generate, "--generate-only", "--out", str(stimulus)], base, work / "stimulus.log")
        if code != 0:
            print(f"scenario generation failed, see {work / 'stimulus.log'}")
            print(f"0 passed, {len(rows)} failed")
            return 1

    problems = warm(rows, base, work, args.jobs)
    if problems:
        print("the unmutated tree fails: " + ", ".join(problems))
        print(f"0 passed, {len(rows)} failed")
        return 1
    print(f"unmutated tree built in {time.time() - started:.0f} s", flush=True)

    # waived rows and unit rows take longest, so they start first
    def job(row):
        outcome = judge(row, work, stimulus, row["id"] in waivers or row["id"] in known)
        print(f"{row['id']} {outcome} after {time.time() - started:.0f} s", flush=True)
        return row["id"], outcome
    order = sorted(rows, key=lambda row: (row["id"] not in waivers and row["id"] not in known,
                                          not row["test"].startswith("unit:")))
    outcomes = dict(jobserver.run_all(job, order, args.jobs))
    outcomes = [outcomes[row["id"]] for row in rows]

    killed = failed = dropped = survivors = 0
    with open(work / "results.tsv", "w") as handle:
        for row, outcome in zip(rows, outcomes):
            if outcome == "survived" and row["id"] in waivers:
                outcome = f"survived, waived: {waivers[row['id']]}"
            elif outcome == "survived" and row["id"] in known:
                outcome = f"survived, known issue: {known[row['id']]}"
                survivors += 1
            print(f"{row['id']}\t{row['file']}\t{row['test']}\t{outcome}", flush=True)
            handle.write(f"{row['id']}\t{outcome}\n")
            killed += outcome == "killed"
            dropped += outcome in ("line gone", "does not build")
            failed += outcome in ("survived", "not run", "timed out")
    waived = len(rows) - killed - failed - dropped - survivors
    print(f"rows left out (line gone or not built): {dropped}, waived as equivalent: {waived}, "
          f"known survivors: {survivors}")
    print(f"{len(rows)} rows in {time.time() - started:.0f} s on {os.cpu_count()} cores")
    print(f"{killed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
