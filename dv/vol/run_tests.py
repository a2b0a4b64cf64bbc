#!/usr/bin/env python3
import argparse
import json
import os
import subprocess
import sys
import threading
import time
import traceback
import zlib
from concurrent.futures import ProcessPoolExecutor, ThreadPoolExecutor

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv", "vol", "model"))

import scenarios  # noqa: E402
import selfcheck  # noqa: E402
from vol_hash import Hasher, HASH_PKG, load_package  # noqa: E402
from vol_params import PROFILES  # noqa: E402
from vol_stim import write_files  # noqa: E402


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


def generate(case, out_root, package_path):
    """Runs in a worker process, which builds its own hasher."""
    started = time.time()
    try:
        profile = case.get("profile", "full")
        hasher = Hasher(PROFILES[profile], load_package(package_path))
        builder, lines, result = scenarios.build(case, hasher)
        folder = os.path.join(out_root, case["name"])
        write_files(folder, case["name"], profile, lines, result, builder.stim.notes)
    except Exception as error:
        traceback.print_exc()
        return None, f"generation failed: {error}"
    return folder, f"generated in {time.time() - started:.1f} s"


def simulate(binary, folder, name, timeout, log_folder=None):
    if not os.path.isfile(binary) or not os.access(binary, os.X_OK):
        return False, f"simulator {binary} not found"
    log_folder = log_folder or folder
    os.makedirs(log_folder, exist_ok=True)
    started = time.time()
    try:
        # registers and RAM models start from random state, seeded per scenario
        seed = zlib.crc32(name.encode()) % 1000000 + 1
        run = subprocess.run([binary, f"+dir={folder}", "+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
                             capture_output=True, text=True, timeout=timeout, cwd=log_folder)
    except subprocess.TimeoutExpired:
        return False, f"timed out after {timeout} s"
    output = run.stdout + run.stderr
    with open(os.path.join(log_folder, "sim.log"), "w") as handle:
        handle.write(output)
    verdict_line = [line for line in output.splitlines() if line.startswith(("PASS ", "FAIL "))]
    elapsed = time.time() - started
    if run.returncode == 0 and verdict_line and verdict_line[-1].split()[:2] == ["PASS", name]:
        return True, f"{elapsed:.1f} s"
    detail = verdict_line[-1] if verdict_line else f"exit {run.returncode}, no PASS/FAIL line"
    return False, detail


def known_failures(path):
    known = {}
    if not os.path.isfile(path):
        raise ValueError(f"{path} is missing")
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


def unit_results(paths):
    out = []
    for path in paths:
        if not os.path.isfile(path):
            out.append(("unit", False, f"unit result {path} missing"))
            continue
        with open(path) as handle:
            lines = [line.split() for line in handle if line.strip()]
        if not lines:
            out.append(("unit", False, f"unit result {path} is empty"))
        for parts in lines:
            if parts[0] == "PASS" and len(parts) >= 2:
                out.append((parts[1], True, "unit"))
            elif parts[0] == "FAIL" and len(parts) >= 2:
                out.append((parts[1], False, " ".join(parts[2:]) or "unit"))
            else:
                out.append(("unit", False, f"unparsed line {' '.join(parts)!r} in {path}"))
    return out


def stimulus_size(folder):
    return sum(entry.stat().st_size for entry in os.scandir(folder) if entry.is_file())


# a run whose only failures are wall-clock time-outs exits with 3, which kills no mutant
def timed_out(outcome):
    return outcome[2].startswith("timed out")


def first_failure(args, ready, binaries, known, results):
    """Runs the formal-size scenarios first, then the smallest stimulus first, until one fails."""
    for name, _, detail in results:
        print(f"failed: {name}: {detail}")
    if results:
        return 1
    ready = sorted(ready, key=lambda entry: (entry[0].get("profile", "full") != "formal", stimulus_size(entry[1])))
    stop = threading.Event()

    def job(entry):
        case, folder = entry
        if stop.is_set():
            return None
        binary = binaries.get(case.get("profile", "full"))
        if binary is None:
            outcome = (case["name"], False, f"no simulator for profile {case.get('profile')}")
        else:
            outcome = (case["name"],) + simulate(binary, folder, case["name"], args.timeout,
                                                 os.path.join(args.out, case["name"]))
        print(f"{'PASS' if outcome[1] else 'FAIL'} {outcome[0]} ({outcome[2]})", flush=True)
        if not outcome[1] and not (case["name"] in known and outcome[2].startswith("FAIL ")) and \
                not timed_out(outcome):
            stop.set()
        return outcome

    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        outcomes = [outcome for outcome in pool.map(job, ready) if outcome]
    failed = [outcome for outcome in outcomes
              if not outcome[1] and not (outcome[0] in known and outcome[2].startswith("FAIL "))]
    print(f"{len(outcomes)} run, {len(failed)} failed, {len(ready) - len(outcomes)} not started")
    if not failed:
        return 0
    return 3 if all(timed_out(outcome) for outcome in failed) else 1


def main():
    parser = argparse.ArgumentParser(description="generate the meter's top-level scenarios with its model and run them")
    parser.add_argument("--sim", default=os.path.join(ROOT, "build", "vol_tb", "Vtb_top"))
    parser.add_argument("--sim-formal", default=os.path.join(ROOT, "build", "vol_tb_formal", "Vtb_top"))
    parser.add_argument("--cases", default=os.path.join(ROOT, "dv", "tests", "cases", "vol"))
    parser.add_argument("--out", default=os.path.join(ROOT, "build", "vol_tests"))
    parser.add_argument("--hash-package", default=HASH_PKG)
    parser.add_argument("--only", nargs="*", default=[])
    parser.add_argument("--generate-only", action="store_true")
    parser.add_argument("--first-failure", action="store_true",
                        help="stop starting scenarios after the first failure")
    parser.add_argument("--stimulus", help="folder of a --generate-only run to use instead of generating")
    parser.add_argument("--profile", help="run only the cases of this size profile")
    parser.add_argument("--unit-results", nargs="*", default=[])
    parser.add_argument("--known-failures", default=os.path.join(ROOT, "dv", "vol", "known_failures.txt"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=1800)
    args = parser.parse_args()

    results = []
    checked = False
    known = {}
    try:
        known = known_failures(args.known_failures)
    except (OSError, ValueError) as error:
        results.append(("known_failures", False, str(error)))
    if not args.stimulus:
        try:
            selfcheck.run(vectors=200, quiet=True, path=args.hash_package)
            checked = True
        except Exception as error:
            results.append(("selfcheck", False, str(error)))

    cases = load_cases(args.cases, set(args.only))
    if args.profile:
        cases = [case for case in cases if case.get("profile", "full") == args.profile]
    if not cases:
        results.append(("cases", False, f"no scenario found in {args.cases}"))
    if args.only and len(cases) != len(set(args.only)):
        found = {case["name"] for case in cases}
        for name in sorted(set(args.only) - found):
            results.append((name, False, "no such case"))
    binaries = {"full": args.sim, "formal": args.sim_formal}

    # stimulus of an earlier --generate-only run is used as it is
    ready = []
    if args.stimulus:
        for case in cases:
            folder = os.path.join(os.path.abspath(args.stimulus), case["name"])
            if os.path.isfile(os.path.join(folder, "stim.txt")):
                ready.append((case, folder))
            else:
                results.append((case["name"], False, f"no stimulus in {folder}"))
    elif checked:
        with ProcessPoolExecutor(max_workers=max(1, args.jobs)) as pool:
            futures = [pool.submit(generate, case, args.out, args.hash_package) for case in cases]
            for case, future in zip(cases, futures):
                folder, detail = future.result()
                print(f"{case['name']}: {detail}", flush=True)
                if folder is None:
                    results.append((case["name"], False, detail))
                else:
                    ready.append((case, folder))
    else:
        results += [(case["name"], False, "not generated, self-check failed") for case in cases]

    if args.first_failure and not args.generate_only:
        return first_failure(args, ready, binaries, known, results)

    if args.generate_only:
        results += [(case["name"], True, "generated") for case, _ in ready]
    else:
        def job(entry):
            case, folder = entry
            binary = binaries.get(case.get("profile", "full"))
            if binary is None:
                return case["name"], False, f"no simulator for profile {case.get('profile')}"
            return (case["name"],) + simulate(binary, folder, case["name"], args.timeout,
                                              os.path.join(args.out, case["name"]) if args.stimulus else None)
        with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
            for outcome in pool.map(job, ready):
                print(f"{'PASS' if outcome[1] else 'FAIL'} {outcome[0]} ({outcome[2]})", flush=True)
                results.append(outcome)

    results += unit_results(args.unit_results)

    # a listed scenario whose simulation fails is reported but not counted, one that passes counts as a
    # failure, and a generation error, missing simulator or time-out is never taken for the listed failure
    if args.generate_only:
        known = {}
    if not args.only and not args.profile:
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
    if failed and failed == len(failures) and all(timed_out(outcome) for outcome in failures):
        return 3
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
