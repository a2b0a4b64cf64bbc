"""Generation, simulation and counting shared by the scenario runners of both blocks."""
import argparse
import json
import multiprocessing
import os
import subprocess
import threading
import time
import traceback
import zlib
from concurrent.futures import ProcessPoolExecutor

import jobserver

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
PROFILES = ("full", "formal", "layout")


def parser(description, build_prefix, cases, out_folder, known_failures, jobs):
    """Options common to both runners. The simulators default to build/<prefix>, <prefix>_formal and
    <prefix>_layout."""
    out = argparse.ArgumentParser(description=description)
    for profile in PROFILES:
        folder = build_prefix if profile == "full" else f"{build_prefix}_{profile}"
        option = "--sim" if profile == "full" else f"--sim-{profile}"
        out.add_argument(option, default=os.path.join(ROOT, "build", folder, "Vtb_top"))
    out.add_argument("--cases", default=os.path.join(ROOT, cases))
    out.add_argument("--out", default=os.path.join(ROOT, "build", out_folder))
    out.add_argument("--only", nargs="*", default=[])
    out.add_argument("--generate-only", action="store_true")
    out.add_argument("--first-failure", action="store_true",
                     help="stop starting scenarios after the first failure")
    out.add_argument("--first", nargs="*", default=[], help="with --first-failure, start these scenarios first")
    out.add_argument("--stimulus", help="folder of a --generate-only run to use instead of generating")
    out.add_argument("--profile", help="run only the cases of this size profile")
    out.add_argument("--unit-results", nargs="*", default=[])
    out.add_argument("--known-failures", default=os.path.join(ROOT, known_failures))
    out.add_argument("--jobs", type=int, default=jobs)
    out.add_argument("--timeout", type=int, default=1800)
    return out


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
            elif parts[0] == "FAIL" and len(parts) >= 2 and parts[2:] == ["build", "error"]:
                out.append((parts[1], False, "build error"))
            elif parts[0] == "FAIL" and len(parts) >= 2:
                # a unit run that ran and failed may be listed as a known failure, as a scenario may
                out.append((parts[1], False, "FAIL " + (" ".join(parts[2:]) or "unit")))
            else:
                out.append(("unit", False, f"unparsed line {' '.join(parts)!r} in {path}"))
    return out


def stimulus_size(folder):
    return sum(entry.stat().st_size for entry in os.scandir(folder) if entry.is_file())


def generate_all(worker, cases, out_root, jobs):
    """Runs worker(case, out_root) in worker processes and returns (case, folder or None, error) for
    each. The worker must be importable by a spawned process and returns its run time."""
    context = multiprocessing.get_context("spawn")
    with ProcessPoolExecutor(max_workers=max(jobs, os.cpu_count() or 1), mp_context=context) as pool:
        def job(case):
            try:
                elapsed = pool.submit(worker, case, out_root).result()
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


# a run whose only failures are wall-clock time-outs exits with 3, which kills no mutant
def timed_out(outcome):
    return outcome[2].startswith("timed out")


def exit_code(failed):
    if not failed:
        return 0
    return 3 if all(timed_out(outcome) for outcome in failed) else 1


# a listed scenario counts as its known failure only when its testbench reported the failure
def known_failure(outcome, known):
    return outcome[0] in known and not outcome[1] and outcome[2].startswith("FAIL ")


def run_one(args, binaries, entry):
    case, stimulus = entry
    outcome = (case["name"],) + simulate(binaries[case.get("profile", "full")], stimulus,
                                         os.path.join(args.out, case["name"]), case["name"], args.timeout)
    print(f"{'PASS' if outcome[1] else 'FAIL'} {outcome[0]} ({outcome[2]})", flush=True)
    return outcome


def first_failure(args, ready, binaries, known, results):
    """Runs the scenarios named by --first, then the formal-size scenarios, then the smallest stimulus
    first, until one fails."""
    if results:
        for name, _, detail in results:
            print(f"failed: {name}: {detail}")
        return 1
    # a formal-size run takes about a second, a full-size one a minute or more
    ready = sorted(ready, key=lambda entry: (entry[0]["name"] not in args.first,
                                             entry[0].get("profile", "full") != "formal", stimulus_size(entry[1])))
    stop = threading.Event()
    lock = threading.Lock()

    # scenarios still queued after a failure are not started
    def job(entry):
        if stop.is_set():
            return None
        outcome = run_one(args, binaries, entry)
        if not outcome[1] and not known_failure(outcome, known) and not timed_out(outcome):
            with lock:
                if not stop.is_set():
                    stop.set()
                    print(f"first failure: {outcome[0]}", flush=True)
        return outcome

    outcomes = [outcome for outcome in jobserver.run_all(job, ready, args.jobs) if outcome]
    failed = [outcome for outcome in outcomes if not outcome[1] and not known_failure(outcome, known)]
    print(f"{len(outcomes)} run, {len(failed)} failed, {len(ready) - len(outcomes)} not started")
    return exit_code(failed)


def main(args, selfcheck, worker):
    """Generates the cases with worker after selfcheck() passes, or takes them from --stimulus, runs them
    and prints the count. Returns the exit code."""
    results = []
    known = {}
    try:
        known = known_failures(args.known_failures)
    except (OSError, ValueError) as error:
        results.append(("known_failures", False, str(error)))

    cases = load_cases(args.cases, set(args.only))
    if args.profile:
        cases = [case for case in cases if case.get("profile", "full") == args.profile]
    if not cases:
        results.append(("cases", False, f"no scenario found in {args.cases}"))
    if args.only and len(cases) != len(set(args.only)):
        found = {case["name"] for case in cases}
        for name in sorted(set(args.only) - found):
            results.append((name, False, "no such case"))
    binaries = {profile: os.path.abspath(getattr(args, "sim" if profile == "full" else f"sim_{profile}"))
                for profile in PROFILES}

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
            selfcheck()
            checked = True
        except Exception as error:
            results.append(("selfcheck", False, str(error)))
            checked = False
        for case in cases:
            if not checked:
                results.append((case["name"], False, "not generated, self-check failed"))
        generated = generate_all(worker, cases, args.out, args.jobs) if checked else []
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
        results += jobserver.run_all(lambda entry: run_one(args, binaries, entry), ready, args.jobs)

    units = unit_results(args.unit_results)
    results += units

    # a listed scenario whose simulation fails is reported but not counted, one that passes counts as a
    # failure, and a generation error, missing simulator or time-out is never taken for the listed failure
    if args.generate_only:
        known = {}
    if not args.only and not args.profile:
        names = {case["name"] for case in cases} | {name for name, _, _ in units}
        results += [(name, False, "listed as a known failure but no such case") for name in known if name not in names]
    passed = 0
    failures = []
    for outcome in results:
        name, ok, detail = outcome
        if known_failure(outcome, known):
            print(f"known failure: {name}: {known[name]}")
        elif name in known and ok:
            print(f"known failure now passes: {name}")
            failures.append((name, False, "known failure now passes"))
        elif ok:
            passed += 1
        else:
            print(f"failed: {name}: {detail}")
            failures.append(outcome)
    print(f"{passed} passed, {len(failures)} failed")
    if not results:
        return 1
    return exit_code(failures)
