#!/usr/bin/env python3
import argparse
import json
import os
import random
import sys
from concurrent.futures import ProcessPoolExecutor

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from scenarios import (  # noqa: E402
    Builder, GENERATORS, ScenarioError, TIME_BASE_NS, mode_word, reason_of, action_of, verdict_at, record_fields,
)
from vol_hash import Hasher  # noqa: E402
from vol_model import CycleModel  # noqa: E402
from vol_params import (  # noqa: E402
    PROFILES, ACT_PASS, ACT_DROP, RSN_CONFORM, RSN_EXCEED, RSN_DETECTED, OP_POL_INSERT, OP_POL_READ,
    REC_INSERT, REC_RELEASE, CAUSE_REL_EXPIRY, CAUSE_REL_REUSE,
)
from vol_stim import make_desc  # noqa: E402

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
CASES = os.path.join(ROOT, "dv", "tests", "cases", "vol")

# detection trace
SEEDS = (1, 2, 3, 4, 5)
WINDOWS = 10
WINDOW_HEADERS = 20_000
GROUP_HEADERS = 4
CYCLE_NS = 40
WINDOW_CYCLES = WINDOW_HEADERS // GROUP_HEADERS * (GROUP_HEADERS + 1)
NS_PER_MS = 1_000_000
THRESHOLD = 50
HOLD_MS = 2
SCAN_INTERVAL = 8
HEAVY_PREFIXES = 20
HEAVY_FACTORS = (2, 10)
NEAR_PREFIXES = 100
NEAR_COUNTS = (20, 24)
LIGHT_POOL = 25_000
LIGHT_SHAPE = 1.2
LIGHT_MAX = 24
MIN_DISTINCT = 20_000

# policing trace
POLICING_RATE = (2048, 8)
POLICING_TOLERANCE_NS = 12_000
POLICING_FRAME = 1500
POLICING_RUN_NS = 100_000_000
POLICING_PROFILE = 1
POLICING_HOLD_MS = 1000
POLICING_CASES = ("policing_accuracy_2x", "policing_accuracy_10x")

TARGET_MISSES = 0
TARGET_LIGHT_LISTED = 0.001
TARGET_NONZERO = 0.5
TARGET_PASSED = 0.99

LISTED = (RSN_CONFORM, RSN_EXCEED, RSN_DETECTED)


class Trace:
    def __init__(self, seed):
        self.seed = seed
        self.heavy = []
        self.near = []
        self.first_window = {}
        self.windows = []
        self.counts = []


def light_count(rng):
    return min(LIGHT_MAX, int(rng.paretovariate(LIGHT_SHAPE)))


def header_cycle(start, position):
    return start + position + position // GROUP_HEADERS


def build_trace(seed):
    rng = random.Random(seed)
    trace = Trace(seed)
    addresses = set()
    while len(addresses) < HEAVY_PREFIXES + NEAR_PREFIXES + LIGHT_POOL:
        addresses.add(rng.getrandbits(32))
    addresses = sorted(addresses)
    rng.shuffle(addresses)
    trace.heavy = addresses[:HEAVY_PREFIXES]
    trace.near = addresses[HEAVY_PREFIXES:HEAVY_PREFIXES + NEAR_PREFIXES]
    pool = addresses[HEAVY_PREFIXES + NEAR_PREFIXES:]
    trace.first_window = {prefix: index * WINDOWS // HEAVY_PREFIXES for index, prefix in enumerate(trace.heavy)}

    low, high = (factor * THRESHOLD for factor in HEAVY_FACTORS)
    for window in range(WINDOWS):
        counts = {prefix: rng.randint(low, high) for prefix in trace.heavy if trace.first_window[prefix] <= window}
        counts.update({prefix: rng.randint(*NEAR_COUNTS) for prefix in trace.near})
        room = WINDOW_HEADERS - sum(counts.values())

        # light prefixes are drawn without replacement within a window, the last one takes what is left
        for prefix in rng.sample(pool, len(pool)):
            if room == 0:
                break
            count = min(light_count(rng), room)
            counts[prefix] = count
            room -= count
        if room:
            raise ValueError("the light pool cannot fill a window")

        headers = [prefix for prefix, count in counts.items() for _ in range(count)]
        rng.shuffle(headers)
        trace.windows.append(headers)
        trace.counts.append(counts)
    return trace


def add_detection(b, trace):
    b.note(f"detection accuracy trace, seed {trace.seed}")
    b.ready(0, 1, 1)
    b.configure(mode=mode_word(), window_ms=1, threshold=THRESHOLD, hold_ms=HOLD_MS, scan_interval=SCAN_INTERVAL)
    start = b.done

    # the bus holds still during initialization, then the first millisecond ends with the free cycle after
    # header 19,999
    b.time(0, TIME_BASE_NS, 0)
    b.time(start, TIME_BASE_NS + CYCLE_NS, CYCLE_NS)

    position = 0
    for headers in trace.windows:
        for prefix in headers:
            b.header(header_cycle(start, position),
                     make_desc(prefix, b.rng.getrandbits(32), True, dst_port=443, protocol=6))
            position += 1
    return start


class WindowProbe:
    """Counts the nonzero counters of each row once the last header of a window has reached S8."""

    def __init__(self, tables):
        self.tables = tables
        self.process = tables.process
        self.epoch = None
        self.fractions = {}
        self.estimates = {}

    def __call__(self, item, gen):
        if item.kind == "hdr" and item.epoch != self.epoch:
            if self.epoch is not None:
                self.snapshot()
            self.epoch = item.epoch
        self.process(item, gen)
        if item.kind == "hdr":
            self.estimates[item.cycle] = getattr(item, "estimate", None)

    def snapshot(self):
        tables = self.tables
        prof = tables.prof
        stamp = self.epoch & prof.stamp_mask
        self.fractions[self.epoch] = [
            sum(1 for s, c in zip(tables.stamp[row], tables.count[row]) if s == stamp and c) / prof.cms_depth
            for row in range(prof.cms_rows)]


def prefix_key(hasher, prefix):
    return hasher.key(make_desc(prefix, 0, True), 0, 32, 64)


def heavy_records(result, keys, end):
    """Scanner releases, reuses in place and inserts that follow a scanner release, for the given keys."""
    last = {}
    figures = {"released": 0, "reused": 0, "after_release": 0}
    for cycle, value in result.events:
        fields = record_fields(value)
        if cycle > end or fields["key"] not in keys:
            continue
        if fields["kind"] == REC_RELEASE and fields["cause"] == CAUSE_REL_EXPIRY:
            figures["released"] += 1
        elif fields["kind"] == REC_RELEASE and fields["cause"] == CAUSE_REL_REUSE:
            figures["reused"] += 1
        elif fields["kind"] == REC_INSERT and last.get(fields["key"]) == (REC_RELEASE, CAUSE_REL_EXPIRY):
            figures["after_release"] += 1
        last[fields["key"]] = (fields["kind"], fields["cause"])
    return figures


def score_detection(trace, result, start, estimates):
    everyone = set().union(*trace.counts)
    light = {prefix for prefix in everyone
             if all(2 * counts.get(prefix, 0) < THRESHOLD for counts in trace.counts)}
    light_peak = 0
    listed = set()
    detected = set()
    misses = []
    crossings = [0] * WINDOWS
    fresh = [0] * WINDOWS
    again = [0] * WINDOWS
    position = 0
    for window, headers in enumerate(trace.windows):
        crossing = {prefix for prefix, count in trace.counts[window].items() if count >= THRESHOLD}
        crossings[window] = len(crossing)
        seen = {}
        inserted = set()
        for prefix in headers:
            cycle = header_cycle(start, position)
            position += 1
            reason = reason_of(verdict_at(result, cycle))
            if reason in LISTED:
                listed.add(prefix)
            if reason == RSN_DETECTED:
                inserted.add(prefix)
                if prefix in crossing:
                    fresh[window] += 1
                    again[window] += prefix in detected
            if prefix in light and estimates.get(cycle):
                light_peak = max(light_peak, estimates[cycle])
            seen[prefix] = seen.get(prefix, 0) + 1
            if seen[prefix] == THRESHOLD and reason not in LISTED:
                misses.append((window, prefix, position - 1, cycle, estimates.get(cycle)))
        detected |= inserted

    heavy_counts = [counts[prefix] for counts in trace.counts for prefix in trace.heavy if prefix in counts]
    light_listed = sum(1 for prefix in light if prefix in listed)
    return {
        "seed": trace.seed,
        "distinct": len(everyone),
        "heavy_min": min(heavy_counts),
        "heavy_max": max(heavy_counts),
        "crossings": crossings,
        "fresh": fresh,
        "again": again,
        "misses": len(misses),
        "miss_list": misses,
        "light": len(light),
        "light_listed": light_listed,
        "light_fraction": light_listed / len(light),
        "near_listed": sum(1 for prefix in trace.near if prefix in listed),
        "light_peak": light_peak,
        "listed": len(listed),
    }


def measure_detection(seed):
    prof = PROFILES["full"]
    hasher = Hasher(prof)
    trace = build_trace(seed)
    b = Builder(f"detection_accuracy_{seed}", "full", hasher, seed)
    start = add_detection(b, trace)
    model = CycleModel(prof, hasher)
    probe = WindowProbe(model.tables)
    model.tables.process = probe
    result = model.run(b.stim.sorted_lines())
    probe.snapshot()

    problems = []
    headers = WINDOWS * WINDOW_HEADERS
    if result.accepts != [header_cycle(start, position) for position in range(headers)]:
        problems.append("the trace stalled")
    last = header_cycle(start, headers - 1)
    ends = [cycle for cycle in result.trace["window_end"] if cycle < last]
    if ends != [start + WINDOW_CYCLES * window - 1 for window in range(1, WINDOWS)]:
        problems.append("the meter's windows do not hold 20,000 headers each")
    if sorted(probe.fractions) != list(range(WINDOWS)):
        problems.append(f"headers carried epochs {sorted(probe.fractions)}")

    figures = score_detection(trace, result, start, probe.estimates)
    heavy = {prefix_key(hasher, prefix) for prefix in trace.heavy}
    figures.update(heavy_records(result, heavy, start + WINDOWS * WINDOW_CYCLES))
    figures["nonzero"] = [probe.fractions.get(window, [0.0] * prof.cms_rows) for window in range(WINDOWS)]
    quiet = [window for window in range(WINDOWS) if not figures["fresh"][window]]
    if quiet:
        problems.append(f"no fresh detection in windows {quiet}")
    if not figures["after_release"]:
        problems.append("no heavy prefix was detected again after a scanner release")
    figures["problems"] = problems
    return figures


# policing trace, also a top-level scenario

def frame_spacing(factor):
    mant, exp = POLICING_RATE
    numerator = POLICING_FRAME * mant << exp
    denominator = 65536 * factor
    if numerator % denominator:
        raise ValueError(f"frames at {factor} times the rate are not a whole number of nanoseconds apart")
    return numerator // denominator


def score_policing(result, accepts, times, lengths):
    """Worst excess over any interval of passing headers, and the bytes passed, exact in scaled units."""
    mant, exp = POLICING_RATE
    byte_unit = mant << exp
    tolerance = POLICING_TOLERANCE_NS * 65536
    total = 0
    lowest = None
    worst = None
    for cycle in accepts:
        verdict = verdict_at(result, cycle)
        if action_of(verdict) != ACT_PASS or reason_of(verdict) not in (RSN_CONFORM, RSN_DETECTED):
            continue
        time = times[cycle] * 65536
        start = total * byte_unit - time
        lowest = start if lowest is None else min(lowest, start)
        total += lengths[cycle]
        excess = total * byte_unit - time - lowest - tolerance
        worst = excess if worst is None else max(worst, excess)
    allowed = POLICING_RUN_NS * 65536 / byte_unit
    return {
        "passed": total,
        "allowed": allowed,
        "fraction": total / allowed,
        "worst_excess": (worst if worst is not None else 0) / byte_unit,
        "bound_met": worst is None or worst <= 0,
    }


def policing_accuracy(b, factor=10):
    spacing = frame_spacing(factor)
    frames = -(-POLICING_RUN_NS // spacing)
    b.note(f"policing accuracy trace: a listed prefix sends {POLICING_FRAME}-byte frames at {factor} times its rate"
           f" for {POLICING_RUN_NS // NS_PER_MS} ms of bus time")
    b.time(0, TIME_BASE_NS, spacing)
    b.ready(0, 1, 1)
    b.configure(profiles={POLICING_PROFILE: {"rate": POLICING_RATE, "tolerance": POLICING_TOLERANCE_NS,
                                             "action": ACT_DROP}})
    src = b.prefix()
    at = b.sw(OP_POL_INSERT, src.key(), b.done, arg=POLICING_HOLD_MS, profile=POLICING_PROFILE)
    start = at + 40
    times = {}
    lengths = {}
    for index in range(frames):
        cycle = start + index
        times[cycle] = index * spacing
        lengths[cycle] = POLICING_FRAME
        b.header(cycle, src.desc(frame_len=POLICING_FRAME))

    tail = start + frames + 20
    b.counters(tail)
    b.sw(OP_POL_READ, src.key(), b.rnext + 4)
    b.sw_results(b.wnext + 14)

    def check(result):
        planned = list(range(start, start + frames))
        b.check(result.accepts == planned, "input stalled")
        b.check(reason_of(verdict_at(result, start)) == RSN_CONFORM, "the first frame found no entry")
        figures = score_policing(result, planned, times, lengths)
        b.policing = figures
        b.check(figures["bound_met"], f"{figures['worst_excess']:.3f} bytes beyond rate x t plus the tolerance")
        b.check(figures["fraction"] >= TARGET_PASSED,
                f"{figures['passed']} bytes passed, {figures['fraction']:.4f} of rate x run")
        b.note(f"{factor} times the rate: {figures['passed']} bytes passed, rate x run {figures['allowed']:.0f}")
    b.checks.append(check)


def measure_policing(path):
    with open(path) as handle:
        case = json.load(handle)
    case.setdefault("name", os.path.basename(path)[:-5].split("_", 1)[-1])
    figures = {"name": case["name"], "factor": case.get("params", {}).get("factor", 10), "problems": []}
    hasher = Hasher(PROFILES[case.get("profile", "full")])
    builder = Builder(case["name"], case.get("profile", "full"), hasher, case.get("seed", 1))
    builder.policing = {}
    try:
        GENERATORS[case["generator"]](builder, **case.get("params", {}))
        result = builder.model().run(builder.stim.sorted_lines())
        for check in builder.checks:
            check(result)
    except ScenarioError as error:
        figures["problems"].append(str(error))
    figures.update(builder.policing)
    return figures


def policing_paths(folder):
    paths = {}
    for entry in sorted(os.listdir(folder)):
        if entry.endswith(".json") and entry[:-5].split("_", 1)[-1] in POLICING_CASES:
            paths[entry[:-5].split("_", 1)[-1]] = os.path.join(folder, entry)
    return [paths.get(name) for name in POLICING_CASES]


def main():
    parser = argparse.ArgumentParser(description="detection and policing accuracy of the meter's model")
    parser.add_argument("--seeds", type=int, nargs="*", default=list(SEEDS))
    parser.add_argument("--cases", default=CASES)
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--skip-detection", action="store_true")
    parser.add_argument("--skip-policing", action="store_true")
    args = parser.parse_args()
    ok = True

    jobs = []
    with ProcessPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        if not args.skip_detection:
            jobs += [("detection", seed, pool.submit(measure_detection, seed)) for seed in args.seeds]
        if not args.skip_policing:
            for name, path in zip(POLICING_CASES, policing_paths(args.cases)):
                if path is None:
                    print(f"policing case {name} not found in {args.cases}")
                    ok = False
                else:
                    jobs.append(("policing", name, pool.submit(measure_policing, path)))
        detection = [(seed, job.result()) for kind, seed, job in jobs if kind == "detection"]
        policing = [(name, job.result()) for kind, name, job in jobs if kind == "policing"]

    if detection:
        print("detection  seed  distinct  heavy_counts  crossings  misses  fresh_windows  fresh  redetected"
              "  after_release  scanner_released  reused  light  light_listed  near_listed  light_peak  nonzero_min"
              "  nonzero_max")
        for seed, figures in detection:
            rows = [value for window in figures["nonzero"] for value in window]
            print(f"{'':9s}  {seed:4d}  {figures['distinct']:8d}  {figures['heavy_min']:5d}-{figures['heavy_max']:<6d}"
                  f"  {sum(figures['crossings']):9d}  {figures['misses']:6d}"
                  f"  {sum(1 for count in figures['fresh'] if count):10d}/{WINDOWS:<2d}  {sum(figures['fresh']):5d}"
                  f"  {sum(figures['again']):10d}  {figures['after_release']:13d}  {figures['released']:16d}"
                  f"  {figures['reused']:6d}  {figures['light']:5d}  {figures['light_listed']:12d}"
                  f"  {figures['near_listed']:11d}  {figures['light_peak']:10d}  {min(rows):11.4f}  {max(rows):11.4f}")
        print("seed  window  crossings  fresh  redetected  row0    row1    row2    row3")
        for seed, figures in detection:
            for window, rows in enumerate(figures["nonzero"]):
                print(f"{seed:4d}  {window:6d}  {figures['crossings'][window]:9d}  {figures['fresh'][window]:5d}"
                      f"  {figures['again'][window]:10d}  " + "  ".join(f"{value:.4f}" for value in rows))
        for seed, figures in detection:
            for window, prefix, position, cycle, estimate in figures["miss_list"][:10]:
                print(f"seed {seed}: prefix {prefix:08x} not listed in window {window} at header {position}"
                      f" (cycle {cycle}), true count {THRESHOLD}, estimate {estimate}")
            for problem in figures["problems"]:
                print(f"seed {seed}: {problem}")
        worst = {
            "misses": max(figures["misses"] for _, figures in detection),
            "light": max(figures["light_fraction"] for _, figures in detection),
            "nonzero": min(min(min(rows) for rows in figures["nonzero"]) for _, figures in detection),
            "distinct": min(figures["distinct"] for _, figures in detection),
        }
        print(f"detection worst misses {worst['misses']} (target {TARGET_MISSES})")
        print(f"detection worst light_listed {worst['light']:.5f} (target <= {TARGET_LIGHT_LISTED})")
        print(f"detection worst nonzero {worst['nonzero']:.4f} (required >= {TARGET_NONZERO})")
        print(f"detection fewest distinct prefixes {worst['distinct']} (required >= {MIN_DISTINCT})")
        met = (worst["misses"] <= TARGET_MISSES and worst["light"] <= TARGET_LIGHT_LISTED
               and worst["nonzero"] >= TARGET_NONZERO and worst["distinct"] >= MIN_DISTINCT
               and not any(figures["problems"] for _, figures in detection))
        print(f"detection targets {'met' if met else 'missed'}", flush=True)
        ok = ok and met

    if policing:
        met = True
        print("policing  rate  passed_bytes  rate_x_run  passed_fraction  worst_excess_bytes  interval_bound")
        for name, figures in policing:
            if figures["problems"]:
                print(f"{name}: {'; '.join(figures['problems'])}")
                met = False
                if "passed" not in figures:
                    continue
            print(f"{'':8s}  {figures['factor']:3d}x  {figures['passed']:12d}  {figures['allowed']:10.0f}"
                  f"  {figures['fraction']:15.4f}  {figures['worst_excess']:18.3f}"
                  f"  {'met' if figures['bound_met'] else 'missed'}")
            met = met and figures["bound_met"] and figures["fraction"] >= TARGET_PASSED
        print(f"policing targets {'met' if met else 'missed'} (passed fraction >= {TARGET_PASSED},"
              f" no interval beyond rate x t plus {POLICING_TOLERANCE_NS} ns of bytes)", flush=True)
        ok = ok and met
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
