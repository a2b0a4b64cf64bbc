#!/usr/bin/env python3
import argparse
import json
import multiprocessing
import os
import pathlib
import subprocess
import threading
import sys
import time
import traceback
import zlib
from concurrent.futures import ProcessPoolExecutor

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
sys.path.insert(0, os.path.join(ROOT, "dv"))

import jobserver  # noqa: E402
import scenarios  # noqa: E402
import selfcheck  # noqa: E402
from shm_hash import Hasher  # noqa: E402
from shm_params import PROFILES  # noqa: E402
from stimfile import write_files  # noqa: E402


def load_cases(folder, only):
    cases = []
    for entry in sorted(os.listdir(folder)):
        if not entry.endswith(".json"):
            continue
        with open(os.path.join(folder, entry)) as handle:
            case = json.load(handle)
        case.setdefault("name", entry[:-5].split("_", 1)[-1])
        if only and case["name"] not in only:
            continue
        cases.append(case)
    return cases


def generate(case, out_root, hashers):
    profile = case.get("profile", "full")
    builder, lines, result = scenarios.build(case, hashers[profile])
    folder = os.path.join(out_root, case["name"])
    write_files(folder, case["name"], profile, lines, result, builder.stim.notes)
    return folder


WORKER_HASHERS = {}


def generate_in_worker(case, out_root):
    profile = case.get("profile", "full")
    if profile not in WORKER_HASHERS:
        WORKER_HASHERS[profile] = Hasher(PROFILES[profile])
    started = time.time()
    generate(case, out_root, WORKER_HASHERS)
    return time.time() - started


def generate_all(cases, out_root, jobs):
    """Generates the cases in worker processes and returns (case, folder or None, error) for each."""
    context = multiprocessing.get_context("spawn")
    with ProcessPoolExecutor(max_workers=max(jobs, os.cpu_count() or 1), mp_context=context) as pool:
        def job(case):
            try:
                elapsed = pool.submit(generate_in_worker, case, out_root).result()
            except Exception as error:
                traceback.print_exception(error)
                return case, None, f"generation failed: {error}"
            print(f"generated {case['name']} in {elapsed:.1f} s", flush=True)
            return case, os.path.join(out_root, case["name"]), ""
        return jobserver.run_all(job, cases, jobs)


def simulate(binary, stimulus, folder, name, timeout):
    if not os.path.isfile(binary) or not os.access(binary, os.X_OK):
        return False, f"simulator {binary} not found"
    os.makedirs(folder, exist_ok=True)
    started = time.time()
    try:
        # registers and RAM models start from random state, seeded per scenario
        seed = zlib.crc32(name.encode()) % 1000000 + 1
        run = subprocess.run([binary, f"+dir={stimulus}", "+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
                             capture_output=True, text=True, timeout=timeout, cwd=folder)
    except subprocess.TimeoutExpired:
        return False, f"timed out after {timeout} s"
    output = run.stdout + run.stderr
    with open(os.path.join(folder, "sim.log"), "w") as handle:
        handle.write(output)
    verdict_line = [line for line in output.splitlines() if line.startswith(("PASS ", "FAIL "))]
    elapsed = time.time() - started
    if run.returncode == 0 and verdict_line and verdict_line[-1].split()[:2] == ["PASS", name]:
        return True, f"{elapsed:.1f} s"
    detail = verdict_line[-1] if verdict_line else f"exit {run.returncode}, no PASS/FAIL line"
    return False, detail


def stimulus_size(folder):
    return sum(entry.stat().st_size for entry in pathlib.Path(folder).iterdir() if entry.is_file())


def known_failures(path):
    known = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split(None, 1)
            if len(parts) != 2:
                raise ValueError(f"{path} line {number}: expected a name and a reason")
            known[parts[0]] = parts[1]
    return known


def unit_results(path):
    if not os.path.isfile(path):
        return [("unit", False, f"unit results {path} missing")]
    out = []
    with open(path) as handle:
        for line in handle:
            parts = line.split()
            if not parts:
                continue
            if parts[0] == "PASS" and len(parts) >= 2:
                out.append((parts[1], True, "unit"))
            elif parts[0] == "FAIL" and len(parts) >= 2:
                out.append((parts[1], False, " ".join(parts[2:]) or "unit"))
            else:
                out.append(("unit", False, f"unparsed line {line.strip()!r}"))
    return out


def first_failure(args, ready, binaries, known, results):
    """Runs scenarios, formal size first, then smallest stimulus first, until one fails."""
    if results:
        for name, _, detail in results:
            print(f"failed: {name}: {detail}")
        return 1
    # a formal-size run takes about a second, a full-size one a minute or more
    ready = sorted(ready, key=lambda entry: (entry[0].get("profile", "full") != "formal", stimulus_size(entry[1])))
    stop = threading.Event()

    # scenarios still queued after a failure are not started
    def job(entry):
        case, stimulus = entry
        if stop.is_set():
            return None
        folder = os.path.join(args.out, case["name"])
        outcome = (case["name"],) + simulate(binaries[case.get("profile", "full")], stimulus, folder,
                                             case["name"], args.timeout)
        print(f"{'PASS' if outcome[1] else 'FAIL'} {outcome[0]} ({outcome[2]})", flush=True)
        if not outcome[1] and case["name"] not in known and not timed_out(outcome):
            stop.set()
        return outcome

    outcomes = [outcome for outcome in jobserver.run_all(job, ready, args.jobs) if outcome]
    failed = [outcome for outcome in outcomes if not outcome[1] and outcome[0] not in known]
    print(f"{len(outcomes)} run, {len(failed)} failed, {len(ready) - len(outcomes)} not started")
    return exit_code(failed)


# a run whose only failures are wall-clock time-outs exits with 3, which kills no mutant
def timed_out(outcome):
    return outcome[2].startswith("timed out")


def exit_code(failed):
    if not failed:
        return 0
    return 3 if all(timed_out(outcome) for outcome in failed) else 1


def main():
    parser = argparse.ArgumentParser(description="generate the top-level scenarios with the model and run them")
    parser.add_argument("--sim", default=os.path.join(ROOT, "build", "tb", "Vtb_top"))
    parser.add_argument("--sim-formal", default=os.path.join(ROOT, "build", "tb_formal", "Vtb_top"))
    parser.add_argument("--sim-layout", default=os.path.join(ROOT, "build", "tb_layout", "Vtb_top"))
    parser.add_argument("--cases", default=os.path.join(ROOT, "dv", "tests", "cases"))
    parser.add_argument("--out", default=os.path.join(ROOT, "build", "tests"))
    parser.add_argument("--only", nargs="*", default=[])
    parser.add_argument("--generate-only", action="store_true")
    parser.add_argument("--first-failure", action="store_true",
                        help="stop starting scenarios after the first failure")
    parser.add_argument("--stimulus", help="folder of a --generate-only run to use instead of generating")
    parser.add_argument("--profile", help="run only the cases of this size profile")
    parser.add_argument("--unit-results")
    parser.add_argument("--known-failures", default=os.path.join(ROOT, "dv", "tests", "known_failures.txt"))
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--timeout", type=int, default=1800)
    args = parser.parse_args()

    results = []
    known = {}
    try:
        known = known_failures(args.known_failures)
    except (OSError, ValueError) as error:
        results.append(("known_failures", False, str(error)))

    cases = load_cases(args.cases, set(args.only))
    if args.profile:
        cases = [case for case in cases if case.get("profile", "full") == args.profile]
    if args.only and len(cases) != len(set(args.only)):
        found = {case["name"] for case in cases}
        for name in sorted(set(args.only) - found):
            results.append((name, False, "no such case"))
    binaries = {"full": args.sim, "formal": args.sim_formal, "layout": args.sim_layout}

    # stimulus of an earlier --generate-only run is used as it is
    ready = []
    if args.stimulus:
        for case in cases:
            folder = os.path.join(os.path.abspath(args.stimulus), case["name"])
            if os.path.isfile(os.path.join(folder, "stim.txt")):
                ready.append((case, folder))
            else:
                results.append((case["name"], False, f"no stimulus in {folder}"))
    else:
        try:
            selfcheck.run(vectors=500, quiet=True)
            checked = True
        except Exception as error:
            results.append(("selfcheck", False, str(error)))
            checked = False
        for case in cases:
            if not checked:
                results.append((case["name"], False, "not generated, self-check failed"))
        generated = generate_all(cases, args.out, args.jobs) if checked else []
        for case, folder, error in generated:
            if folder:
                ready.append((case, folder))
            else:
                results.append((case["name"], False, error))

    if args.first_failure and not args.generate_only:
        return first_failure(args, ready, binaries, known, results)

    if args.generate_only:
        results += [(case["name"], True, "generated") for case, _ in ready]
    else:
        # the longest runs start first
        ready.sort(key=lambda entry: -stimulus_size(entry[1]))

        def job(entry):
            case, stimulus = entry
            binary = binaries[case.get("profile", "full")]
            folder = os.path.join(args.out, case["name"])
            outcome = (case["name"],) + simulate(binary, stimulus, folder, case["name"], args.timeout)
            print(f"{'PASS' if outcome[1] else 'FAIL'} {outcome[0]} ({outcome[2]})", flush=True)
            return outcome
        results += jobserver.run_all(job, ready, args.jobs)

    if args.unit_results:
        results += unit_results(args.unit_results)

    # a listed scenario whose simulation fails is reported but not counted, one that passes counts as a
    # failure, and a generation error, missing simulator or time-out is never taken for the listed failure
    if args.generate_only:
        known = {}
    if not args.only:
        names = {case["name"] for case in cases}
        results += [(name, False, "listed as a known failure but no such case") for name in known if name not in names]
    passed = failed = 0
    failures = []
    for name, ok, detail in results:
        if name in known and not ok and detail.startswith("FAIL "):
            print(f"known failure: {name}: {known[name]}")
        elif name in known and ok:
            print(f"known failure now passes: {name}")
            failed += 1
        elif ok:
            passed += 1
        else:
            print(f"failed: {name}: {detail}")
            failed += 1
            failures.append((name, ok, detail))
    print(f"{passed} passed, {failed} failed")
    if not results:
        return 1
    if failed and failed == len(failures):
        return exit_code(failures)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
