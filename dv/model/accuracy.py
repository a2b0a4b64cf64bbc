#!/usr/bin/env python3
import argparse
import math
import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from shm_params import PROFILES, RSN_LISTED  # noqa: E402

HEADERS = 200_000
SOURCES = 14_000
SCANNERS = 50
SCANNER_DESTINATIONS = 128
BENIGN_MAX_DESTINATIONS = 32
DISTINCT_THRESHOLD = 64
BITMAP_BITS = 128
SEEDS = (1, 2, 3, 4, 5, 26, 73, 426, 1577, 1656, 2363, 5643, 5946)
STRESS_SEEDS = (1, 2, 3, 4, 5, 11, 12, 26, 58, 73, 346, 416, 426, 949, 1577, 1656, 2059, 2930, 3142, 3397, 5012,
                5643, 5946)
LATE_SEEDS = (1, 2, 3, 4, 5, 13, 25, 26, 48, 73, 103, 110, 157, 198)
LATE_STRESS_SEEDS = (1, 2, 3, 4, 5, 7, 25, 26, 39, 48, 59, 73, 76, 97, 147, 148, 161, 175, 179, 190, 728, 942,
                     1230, 2059, 2814, 3142, 4206, 5333, 5681, 5930)
TIME_START_NS = 0x0000_1234_5678_0000

TARGET_SCANNERS_BLOCKED = 0.99
TARGET_BENIGN_BLOCKED = 0.001
TARGET_WRITES_PER_BENIGN = 0.15


# a source sends 7 destinations on average before its first admitted one
ADMISSION_LEAD = 7

# stress variant: extra benign sources, drawn like the trace's own, raise the sketch occupancy
STRESS_SOURCES = 55_000

# late variant: every scanner header lies in the last fifth of the trace
LATE_SHARE = 0.2


def ones_threshold(distinct=DISTINCT_THRESHOLD, bits=BITMAP_BITS):
    return max(1, math.floor(bits * (1 - (1 - 1 / bits) ** (distinct - ADMISSION_LEAD)) + 0.5))


def admission_miss(threshold=None, destinations=SCANNER_DESTINATIONS, bits=BITMAP_BITS, rate=1 / 8):
    """Chance that a scanner with a slot of its own from its first admitted destination ends below threshold."""
    if threshold is None:
        threshold = ones_threshold()

    # occupancy of the bitmap after each number of counted destinations
    occupancy = [1.0] + [0.0] * bits
    below = [1.0]
    for _ in range(destinations):
        following = [0.0] * (bits + 1)
        for ones, chance in enumerate(occupancy):
            following[ones] += chance * ones / bits
            if ones < bits:
                following[ones + 1] += chance * (bits - ones) / bits
        occupancy = following
        below.append(sum(occupancy[:threshold]))

    # first admitted destination at each position, or none at all
    miss = (1 - rate) ** destinations
    for first in range(1, destinations + 1):
        miss += (1 - rate) ** (first - 1) * rate * below[destinations + 1 - first]
    return miss


def benign_count(rng):
    return min(BENIGN_MAX_DESTINATIONS, 1 + int(rng.expovariate(1 / 3)))


class Trace:
    def __init__(self, seed):
        self.seed = seed
        self.sources = []
        self.scanner = []
        self.destinations = []
        self.headers = []


def build_trace(seed):
    rng = random.Random(seed)
    trace = Trace(seed)
    addresses = set()
    while len(addresses) < SOURCES:
        addresses.add(rng.getrandbits(32))
    trace.sources = sorted(addresses)
    rng.shuffle(trace.sources)
    trace.scanner = [index < SCANNERS for index in range(SOURCES)]

    # destinations: scanners 128 distinct, benign 1 + floor of an exponential of mean 3, at most 32
    for index in range(SOURCES):
        if trace.scanner[index]:
            count = SCANNER_DESTINATIONS
        else:
            count = benign_count(rng)
        chosen = set()
        while len(chosen) < count:
            chosen.add(rng.getrandbits(32))
        trace.destinations.append(sorted(chosen))

    # every source visits each of its destinations once, the remaining headers repeat
    # a benign source's destinations, sources picked uniformly
    headers = []
    for index in range(SOURCES):
        for dst in trace.destinations[index]:
            headers.append((index, dst))
    benign = [index for index in range(SOURCES) if not trace.scanner[index]]
    while len(headers) < HEADERS:
        index = rng.choice(benign)
        headers.append((index, rng.choice(trace.destinations[index])))
    if len(headers) > HEADERS:
        raise ValueError("destination draw exceeds the header budget")
    rng.shuffle(headers)
    trace.headers = headers
    return trace


def add_stress(trace, extra=STRESS_SOURCES):
    """Extra benign sources that send to each of their destinations once, mixed into the trace in order."""
    rng = random.Random(1_000_003 * trace.seed + extra)
    taken = set(trace.sources)
    first = len(trace.sources)
    while len(trace.sources) < first + extra:
        addr = rng.getrandbits(32)
        if addr not in taken:
            taken.add(addr)
            trace.sources.append(addr)
    added = []
    for index in range(first, first + extra):
        chosen = set()
        count = benign_count(rng)
        while len(chosen) < count:
            chosen.add(rng.getrandbits(32))
        trace.destinations.append(sorted(chosen))
        trace.scanner.append(False)
        added += [(index, dst) for dst in trace.destinations[index]]
    rng.shuffle(added)
    total = len(trace.headers) + len(added)
    slots = set(rng.sample(range(total), len(added)))
    original = iter(trace.headers)
    extra_headers = iter(added)
    trace.headers = [next(extra_headers) if position in slots else next(original) for position in range(total)]
    return trace


def add_late(trace, share=LATE_SHARE):
    """Scanner headers moved to random positions in the last share of the trace, each kind in its own order."""
    rng = random.Random(2_000_003 * trace.seed + 1)
    total = len(trace.headers)
    scanner_headers = [header for header in trace.headers if trace.scanner[header[0]]]
    others = iter(header for header in trace.headers if not trace.scanner[header[0]])
    first = total - int(total * share)
    if len(scanner_headers) > total - first:
        raise ValueError("scanner headers exceed the late part of the trace")
    moved = iter(scanner_headers)
    slots = set(rng.sample(range(first, total), len(scanner_headers)))
    trace.headers = [next(moved) if position in slots else next(others) for position in range(total)]
    return trace


def add_to_builder(builder, trace):
    from scenarios import mode_word
    from stimfile import make_desc
    builder.note(f"accuracy trace seed {trace.seed}: {len(trace.headers)} headers, {len(trace.sources)} sources,"
                 f" {SCANNERS} scanners")
    builder.time(0, TIME_START_NS, 3)
    builder.ready(0, 1, 1)
    builder.configure(threshold=ones_threshold(), window_ms=1000, mode=mode_word(action=2))
    start = builder.done
    for offset, (index, dst) in enumerate(trace.headers):
        builder.header(start + offset, make_desc(trace.sources[index], dst, True, dst_port=443, protocol=6))
    builder.accuracy_start = start


def score(trace, result, start=None, items=None):
    """Figures of the trace's own sources, whatever extra sources were mixed in."""
    if start is None:
        start = result.accepts[0]
    own = SOURCES
    blocked = [False] * len(trace.sources)
    benign_headers = benign_writes = 0
    all_headers = all_writes = 0
    by_cycle = {item.cycle: item for item in items} if items else {}
    for offset, (index, _) in enumerate(trace.headers):
        accept = start + offset
        verdict = result.verdict_of[accept][1]
        if verdict & 3:
            blocked[index] = True
        if not trace.scanner[index]:
            item = by_cycle.get(accept)
            written = item is not None and item.sk_write
            all_headers += 1
            all_writes += written
            if index < own:
                benign_headers += 1
                benign_writes += written
    exact = [len(dsts) for dsts in trace.destinations[:own]]
    benign_distinct = sum(exact[i] for i in range(own) if not trace.scanner[i])
    scanners = [i for i in range(own) if exact[i] >= DISTINCT_THRESHOLD]
    benign = [i for i in range(own) if exact[i] <= BENIGN_MAX_DESTINATIONS]
    extra_blocked = sum(blocked[own:])
    return {
        "seed": trace.seed,
        "scanners_blocked": sum(blocked[i] for i in scanners) / len(scanners),
        "benign_blocked": sum(blocked[i] for i in benign) / len(benign),
        "benign_blocked_count": sum(blocked[i] for i in benign),
        "writes_per_benign": benign_writes / benign_headers if items else None,
        "distinct_per_benign": benign_distinct / benign_headers,
        "extra_blocked": extra_blocked,
        "writes_per_any_benign": all_writes / all_headers if items else None,
        "missed_scanners": [i for i in scanners if not blocked[i]],
    }


def own_slot(trace, start, items):
    """Per scanner, the position of its first admitted destination and the ones it sets from there on."""
    by_cycle = {item.cycle: item for item in items}
    first = {}
    bitmap = {}
    sent = {}
    for offset, (index, _) in enumerate(trace.headers):
        if not trace.scanner[index]:
            continue
        item = by_cycle[start + offset]
        sent[index] = sent.get(index, 0) + 1
        if index not in first and item.admit:
            first[index] = sent[index]
        if index in first:
            bitmap[index] = bitmap.get(index, 0) | 1 << item.bit
    return {index: (first.get(index), bitmap.get(index, 0).bit_count()) for index in sent}


def measure(seed, stress=False, late=False):
    from shm_cycle import CycleModel
    from shm_hash import Hasher
    from scenarios import Builder
    prof = PROFILES["full"]
    hasher = Hasher(prof)
    trace = build_trace(seed)
    if stress:
        add_stress(trace)
    if late:
        add_late(trace)
    builder = Builder(f"accuracy_{seed}", "full", hasher, seed)
    add_to_builder(builder, trace)
    model = CycleModel(prof, hasher, keep_items=True)
    result = model.run(builder.stim.sorted_lines())
    if result.accepts != list(range(builder.accuracy_start, builder.accuracy_start + len(trace.headers))):
        raise AssertionError("the accuracy trace stalled")
    figures = score(trace, result, builder.accuracy_start, result.items)
    valid = sum(1 for row in model.tables.sk for slot in row if slot[0])
    figures["occupancy"] = valid / (prof.sk_sets * prof.sk_ways)
    figures["headers"] = len(trace.headers)
    slots = own_slot(trace, builder.accuracy_start, result.items)
    figures["misses"] = [(trace.sources[index],) + slots[index] for index in figures["missed_scanners"]]
    return figures


def main():
    parser = argparse.ArgumentParser(description="detection accuracy of the model on the accuracy trace")
    parser.add_argument("--seeds", type=int, nargs="*",
                        help="seeds of every variant, instead of each variant's own list")
    parser.add_argument("--stress", action="store_true",
                        help=f"also run the stress variant, {STRESS_SOURCES} extra benign sources, on its own seeds")
    parser.add_argument("--stress-only", action="store_true", help="run only the stress variant")
    parser.add_argument("--late", action="store_true",
                        help="also run the late variant of each chosen trace, scanners in the last fifth")
    parser.add_argument("--late-only", action="store_true", help="run only the late variant of each chosen trace")
    args = parser.parse_args()
    kinds = [] if args.stress_only else [False]
    if args.stress or args.stress_only:
        kinds.append(True)
    variants = [] if args.late_only else [(stress, False) for stress in kinds]
    if args.late or args.late_only:
        variants += [(stress, True) for stress in kinds]
    threshold = ones_threshold()
    print(f"threshold: {DISTINCT_THRESHOLD} distinct is a ones-count of {threshold}")
    scanner_miss = admission_miss(threshold)
    print(f"admission alone: a scanner with a slot of its own ends below {threshold} ones with probability"
          f" {scanner_miss:.3e}, and a trace of {SCANNERS} scanners misses one with probability"
          f" {1 - (1 - scanner_miss) ** SCANNERS:.3e}")
    # distinct_per_benign is the write count a header-per-new-bit sketch needs if it tracks every source
    print("trace        seed  headers  scanners_blocked  benign_blocked  writes_per_benign_header"
          "  distinct_per_benign_header  occupancy_at_end")
    ok = True
    names = {(False, False): "trace", (True, False): "stress", (False, True): "late", (True, True): "late-stress"}
    own_seeds = {(False, False): SEEDS, (True, False): STRESS_SEEDS,
                 (False, True): LATE_SEEDS, (True, True): LATE_STRESS_SEEDS}
    for stress, late in variants:
        rows = []
        name = names[(stress, late)]
        seeds = args.seeds or own_seeds[(stress, late)]
        for seed in seeds:
            figures = measure(seed, stress, late)
            rows.append(figures)
            print(f"{name:11s}  {seed:4d}  {figures['headers']:7d}  {figures['scanners_blocked']:16.4f}"
                  f"  {figures['benign_blocked']:14.5f}  {figures['writes_per_benign']:24.4f}"
                  f"  {figures['distinct_per_benign']:26.4f}  {figures['occupancy']:16.3f}", flush=True)
            # a miss is by admission alone when a slot of its own would not have crossed either
            for address, first, ones in figures["misses"]:
                cause = "admission alone" if ones < threshold else "replacement rule"
                where = f"first admitted destination {first}" if first else "no destination admitted"
                print(f"             missed scanner {address >> 24}.{address >> 16 & 255}.{address >> 8 & 255}"
                      f".{address & 255}, {where}, {ones} ones with a slot of its own: {cause}")
            if stress:
                print(f"             extra sources blocked {figures['extra_blocked']},"
                      f" writes per benign header with the extra sources {figures['writes_per_any_benign']:.4f}")
        worst = {
            "scanners_blocked": min(r["scanners_blocked"] for r in rows),
            "benign_blocked": max(r["benign_blocked"] for r in rows),
            "writes_per_benign": max(r["writes_per_benign"] for r in rows),
        }
        print(f"{name} worst scanners_blocked {worst['scanners_blocked']:.4f} (target >= {TARGET_SCANNERS_BLOCKED})")
        print(f"{name} worst benign_blocked {worst['benign_blocked']:.5f} (target <= {TARGET_BENIGN_BLOCKED})")
        print(f"{name} worst writes_per_benign_header {worst['writes_per_benign']:.4f}"
              f" (target <= {TARGET_WRITES_PER_BENIGN})")
        met = (worst["scanners_blocked"] >= TARGET_SCANNERS_BLOCKED
               and worst["benign_blocked"] <= TARGET_BENIGN_BLOCKED
               and worst["writes_per_benign"] <= TARGET_WRITES_PER_BENIGN)
        print(f"{name} targets {'met' if met else 'missed'}", flush=True)
        ok = ok and met
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
