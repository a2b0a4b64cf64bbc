#!/usr/bin/env python3
"""Apply each row of the mutant table to a copy of the tree and run its test."""
import argparse
import csv
import os
import pathlib
import re
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))

import jobserver  # noqa: E402

PARTS = ("rtl", "dv", "syn", "formal", "Makefile")

# a lighter compile split by module, so that ccache reuses the objects of every module the row leaves
# alone. the scan detector and the meter take their coverage builds, top and unit, which are split
# already and which the coverage stage has put in the cache.
TB_FLAGS = ["TB_CFLAGS=-O1", "TB_VLT_JOBS=2", "VLT_FLAGS=$(VLT_SPLIT)"]

# table, waivers, known survivors and work folder of each block, its scenario runner and testbench
# folders, and the make target and result file of each run of a unit test
BLOCKS = {
    "scan": {
        "table": "dv/mutants/mutants.tsv",
        "waivers": "dv/mutants/waivers.txt",
        "known": "dv/mutants/known_survivors.txt",
        "kills": "dv/mutants/kills.tsv",
        "work": "build/mutants",
        "runner": ["dv/run_tests.py", "--jobs", "2"],
        "testbench": "cov/tb",
        "units": {name: [(f"cov-unit-{run}", f"build/cov/unit/{run}/result.txt") for run in runs]
                  for name, runs in {"ram": ["ram"], "sketch": ["sketch_full", "sketch_formal"],
                                     "bl": ["bl_full", "bl_formal"]}.items()},
    },
    "meter": {
        "table": "dv/vol/mutants.tsv",
        "waivers": "dv/vol/mutant_waivers.txt",
        "known": "dv/vol/known_survivors.txt",
        "kills": "dv/vol/mutant_kills.tsv",
        "work": "build/vol_mutants",
        "runner": ["dv/vol/run_tests.py", "--jobs", "1"],
        "testbench": "vol_cov/tb",
        "units": {name: [(f"vol-cov-unit-{run}", f"build/vol_cov/unit/{run}/result.txt") for run in runs]
                  for name, runs in {"vol_cms": ["vol_cms_full", "vol_cms_formal"],
                                     "vol_pol": ["vol_pol_full", "vol_pol_formal"]}.items()},
    },
    "syn": {
        "table": "dv/syn/mutants.tsv",
        "waivers": "dv/syn/mutant_waivers.txt",
        "known": "dv/syn/known_survivors.txt",
        "work": "build/syn_mutants",
        "runner": ["dv/syn/run_tests.py", "--jobs", "1"],
        "testbench": "syn_tb",
        "units": {name: [(f"syn-unit-record-{run}", f"build/unit/{run}/result.txt") for run in runs]
                  for name, runs in {"syn_sip": ["syn_sip_full"],
                                     "syn_flow": ["syn_flow_formal", "syn_flow_full"]}.items()},
    },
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
def run(command, cwd, log, env=None):
    with open(log, "w") as handle:
        try:
            return subprocess.run(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT, timeout=3600,
                                  env=env).returncode
        except subprocess.TimeoutExpired:
            return None


# a row's scenarios run one at a time in the slot that the row holds, so that nothing runs past the
# first kill. without the jobserver in MAKEFLAGS the runner takes no further slots.
def serial_env():
    env = dict(os.environ)
    env["MAKEFLAGS"] = re.sub(r"--jobserver-(auth|fds)=\S+", "", env.get("MAKEFLAGS", ""))
    return env


def profile_of(stimulus, name):
    try:
        with open(stimulus / name / "stim.txt") as handle:
            words = handle.readline().split()
    except OSError:
        return None
    return words[2] if words[:2] == ["#", "profile"] and len(words) == 3 else None


def killer(tree):
    for log in ("tests_formal.log", "tests.log"):
        path = tree / log
        if path.exists():
            for line in path.read_text(errors="replace").splitlines():
                if line.startswith("first failure: "):
                    return line.split()[2]
    return None


def load_kills(path):
    kills = {}
    if path and path.exists():
        for line in path.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                name, scenario = line.split()
                kills[name] = scenario
    return kills


def unit_run(tree, unit):
    target, result = unit
    if run(["make", "BUILD=build", target], tree, tree / f"{target}.log") is None:
        return "timed out"
    result_file = tree / result
    if not result_file.exists():
        return "not run"
    result = result_file.read_text()
    if "build error" in result:
        return "does not build"
    if result.startswith("FAIL"):
        return "killed"
    return "survived"


# absolute paths, because the coverage rules name their targets so. make then gets an absolute BUILD.
def testbenches(block, tree):
    return (str(tree / "build" / f"{block['testbench']}_formal" / "Vtb_top"),
            str(tree / "build" / block["testbench"] / "Vtb_top"))


def make_testbench(tree, target, log):
    return run(["make", f"BUILD={tree / 'build'}", *TB_FLAGS, target], tree, log)


# the unmutated tree generates the scenarios and builds every testbench that the rows use, which fills
# the cache. its unit runs must pass, because a row cannot fail a unit run that fails without it.
def prepare(block, rows, base, work, stimulus, generate, jobs):
    steps = []
    if any(row["test"].startswith("top:") for row in rows):
        steps += [("generate", None)] if generate else []
        steps += [("top", testbench) for testbench in testbenches(block, base)]
    for name in sorted({row["test"].split(":")[1] for row in rows if row["test"].startswith("unit:")}):
        steps += [("unit", target) for target in block["units"][name]]

    def step(entry):
        kind, item = entry
        if kind == "generate":
            code = run([sys.executable, *block["runner"], "--jobs", str(jobs), "--generate-only", "--out", str(stimulus)],
                       base, work / "stimulus.log")
            return f"scenario generation exit {code}, see {work / 'stimulus.log'}" if code != 0 else ""
        if kind == "unit":
            outcome = unit_run(base, item)
            return f"{item[0]} {outcome}" if outcome != "survived" else ""
        code = make_testbench(base, item, work / f"{pathlib.Path(item).parent.name}.log")
        return f"{item} exit {code}" if code != 0 else ""
    return [problem for problem in jobserver.run_all(step, steps, jobs) if problem]


# a judged row keeps only its logs, because its copy of the tree with the testbench builds takes
# hundreds of megabytes and the rows of both blocks together fill the disk
def prune(tree):
    for path in sorted(tree.rglob("*"), reverse=True):
        if path.is_dir() and not path.is_symlink():
            if not any(path.iterdir()):
                path.rmdir()
        elif path.suffix != ".log":
            path.unlink()


def judge(row, block, work, stimulus, waived, hint):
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
        for unit in block["units"][name]:
            outcome = unit_run(tree, unit)
            if outcome != "survived":
                return outcome
        return "survived"

    formal_tb, full_tb = testbenches(block, tree)
    runner = block["runner"] + ["--sim", full_tb, "--sim-formal", formal_tb]

    def build(target, log):
        code = make_testbench(tree, target, tree / log)
        return {0: "", None: "timed out"}.get(code, "does not build")

    def test(options, log, env=None):
        code = run([sys.executable, *runner, *options, "--stimulus", str(stimulus)], tree, tree / log, env)
        if "no stimulus" in (tree / log).read_text():
            return "not run"
        return {0: "survived", 3: "timed out", None: "timed out"}.get(code, "killed")

    # a waived row is expected to survive, so it runs every scenario, side by side
    if waived:
        for target, log in ((formal_tb, "build_formal.log"), (full_tb, "build.log")):
            problem = build(target, log)
            if problem:
                return problem
        return test([], "tests.log")

    # the scenario that killed the row last time runs first. then the formal-size scenarios, which kill
    # most rows within seconds, so the full-size testbench is built only for a row that they miss.
    passes = [("formal", formal_tb, "build_formal.log", "tests_formal.log"),
              ("full", full_tb, "build.log", "tests.log")]
    if hint and profile_of(stimulus, hint) == "full":
        passes.reverse()
    outcomes = []
    for profile, target, build_log, test_log in passes:
        problem = build(target, build_log)
        if problem:
            return problem
        options = ["--first-failure", "--jobs", "1", "--profile", profile] + (["--first", hint] if hint else [])
        outcome = test(options, test_log, serial_env())
        if outcome == "killed":
            return outcome
        outcomes.append(outcome)
    for outcome in ("not run", "timed out"):
        if outcome in outcomes:
            return outcome
    return "survived"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--block", choices=sorted(BLOCKS), default="scan")
    parser.add_argument("--table")
    parser.add_argument("--waivers")
    parser.add_argument("--work")
    parser.add_argument("--only", nargs="*", default=[])
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--stimulus", help="scenarios generated by an earlier run of the block's runner")
    args = parser.parse_args()
    block = BLOCKS[args.block]
    table, waiver_file, known_file, work = (ROOT / block[key] for key in ("table", "waivers", "known", "work"))

    rows = [row for row in load(pathlib.Path(args.table or table)) if not args.only or row["id"] in args.only]
    kills = load_kills(ROOT / block["kills"] if "kills" in block else None)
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
    stimulus = pathlib.Path(args.stimulus).resolve() if args.stimulus else work / "stimulus"
    if not args.stimulus and stimulus.exists():
        shutil.rmtree(stimulus)
    top_tests = {row["test"] for row in rows if row["test"].startswith("top:")}
    if len(top_tests) > 1:
        print(f"one table holds top-level tests of two blocks: {', '.join(sorted(top_tests))}")
        return 1
    problems = prepare(block, rows, base, work, stimulus, not args.stimulus, args.jobs)
    if problems:
        print("the unmutated tree fails: " + ", ".join(problems))
        print(f"0 passed, {len(rows)} failed")
        return 1
    print(f"unmutated tree ready in {time.time() - started:.0f} s", flush=True)

    # waived rows and unit rows take longest, so they start first
    def job(row):
        outcome = judge(row, block, work, stimulus, row["id"] in waivers or row["id"] in known, kills.get(row["id"]))
        prune(work / row["id"])
        print(f"{row['id']} {outcome} after {time.time() - started:.0f} s", flush=True)
        return row["id"], outcome
    order = sorted(rows, key=lambda row: (row["id"] not in waivers and row["id"] not in known,
                                          not row["test"].startswith("unit:")))
    outcomes = dict(jobserver.run_all(job, order, args.jobs))
    outcomes = [outcomes[row["id"]] for row in rows]

    # the scenario that killed each top-level row, for the block's table of first kills
    with open(work / "kills.tsv", "w") as handle:
        for row, outcome in zip(rows, outcomes):
            scenario = killer(work / row["id"]) if outcome == "killed" else None
            if scenario:
                handle.write(f"{row['id']}\t{scenario}\n")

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
