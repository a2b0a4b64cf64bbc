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
SEEDS = (1, 2, 3, 4, 5)
TIME_START_NS = 0x0000_1234_5678_0000

TARGET_SCANNERS_BLOCKED = 0.99
TARGET_BENIGN_BLOCKED = 0.001
TARGET_WRITES_PER_BENIGN = 0.15


def ones_threshold(distinct=DISTINCT_THRESHOLD, bits=BITMAP_BITS):
    """Expected ones-count after distinct uniform destinations, rounded down."""
    return math.floor(bits * (1 - (1 - 1 / bits) ** distinct))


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
            count = min(BENIGN_MAX_DESTINATIONS, 1 + int(rng.expovariate(1 / 3)))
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


def add_to_builder(builder, trace):
    from scenarios import mode_word
    from stimfile import make_desc
    builder.note(f"accuracy trace seed {trace.seed}: {HEADERS} headers, {SOURCES} sources, {SCANNERS} scanners")
    builder.time(0, TIME_START_NS, 3)
    builder.ready(0, 1, 1)
    builder.configure(threshold=ones_threshold(), window_ms=1000, mode=mode_word(action=2))
    start = builder.done
    for offset, (index, dst) in enumerate(trace.headers):
        builder.header(start + offset, make_desc(trace.sources[index], dst, True, dst_port=443, protocol=6))
    builder.accuracy_start = start


def score(trace, result, start=None, items=None):
    if start is None:
        start = result.accepts[0]
    blocked = [False] * SOURCES
    benign_headers = 0
    benign_writes = 0
    by_cycle = {item.cycle: item for item in items} if items else {}
    for offset, (index, _) in enumerate(trace.headers):
        accept = start + offset
        verdict = result.verdict_of[accept][1]
        if verdict & 3:
            blocked[index] = True
        if not trace.scanner[index]:
            benign_headers += 1
            item = by_cycle.get(accept)
            if item is not None and item.sk_write:
                benign_writes += 1
    exact = [len(dsts) for dsts in trace.destinations]
    benign_distinct = sum(exact[i] for i in range(SOURCES) if not trace.scanner[i])
    scanners = [i for i in range(SOURCES) if exact[i] >= DISTINCT_THRESHOLD]
    benign = [i for i in range(SOURCES) if exact[i] <= BENIGN_MAX_DESTINATIONS]
    return {
        "seed": trace.seed,
        "scanners_blocked": sum(blocked[i] for i in scanners) / len(scanners),
        "benign_blocked": sum(blocked[i] for i in benign) / len(benign),
        "benign_blocked_count": sum(blocked[i] for i in benign),
        "writes_per_benign": benign_writes / benign_headers if items else None,
        "distinct_per_benign": benign_distinct / benign_headers,
    }


def measure(seed):
    from shm_cycle import CycleModel
    from shm_hash import Hasher
    from scenarios import Builder
    prof = PROFILES["full"]
    hasher = Hasher(prof)
    trace = build_trace(seed)
    builder = Builder(f"accuracy_{seed}", "full", hasher, seed)
    add_to_builder(builder, trace)
    model = CycleModel(prof, hasher, keep_items=True)
    result = model.run(builder.stim.sorted_lines())
    if result.accepts != list(range(builder.accuracy_start, builder.accuracy_start + HEADERS)):
        raise AssertionError("the accuracy trace stalled")
    figures = score(trace, result, builder.accuracy_start, result.items)
    occupancy = sum(1 for row in model.tables.sk for slot in row if slot[0])
    figures["sketch_fill"] = occupancy / (prof.sk_sets * prof.sk_ways)
    return figures


def main():
    parser = argparse.ArgumentParser(description="detection accuracy of the model on the accuracy trace")
    parser.add_argument("--seeds", type=int, nargs="*", default=list(SEEDS))
    args = parser.parse_args()
    print(f"threshold: {DISTINCT_THRESHOLD} distinct is a ones-count of {ones_threshold()}")
    # distinct_per_benign is the write count a header-per-new-bit sketch needs if it tracks every source
    print("seed  scanners_blocked  benign_blocked  writes_per_benign_header  distinct_per_benign_header"
          "  sketch_fill_at_end")
    rows = []
    for seed in args.seeds:
        figures = measure(seed)
        rows.append(figures)
        print(f"{seed:4d}  {figures['scanners_blocked']:16.4f}  {figures['benign_blocked']:14.5f}"
              f"  {figures['writes_per_benign']:24.4f}  {figures['distinct_per_benign']:26.4f}"
              f"  {figures['sketch_fill']:18.3f}", flush=True)
    worst = {
        "scanners_blocked": min(r["scanners_blocked"] for r in rows),
        "benign_blocked": max(r["benign_blocked"] for r in rows),
        "writes_per_benign": max(r["writes_per_benign"] for r in rows),
    }
    print(f"worst scanners_blocked {worst['scanners_blocked']:.4f} (target >= {TARGET_SCANNERS_BLOCKED})")
    print(f"worst benign_blocked {worst['benign_blocked']:.5f} (target <= {TARGET_BENIGN_BLOCKED})")
    print(f"worst writes_per_benign_header {worst['writes_per_benign']:.4f} (target <= {TARGET_WRITES_PER_BENIGN})")
    ok = (worst["scanners_blocked"] >= TARGET_SCANNERS_BLOCKED and worst["benign_blocked"] <= TARGET_BENIGN_BLOCKED
          and worst["writes_per_benign"] <= TARGET_WRITES_PER_BENIGN)
    print("targets met" if ok else "targets missed")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
