import random

from shm_params import (
    PROFILES, REG, REG_NAME, OP_BL_INSERT, OP_BL_DELETE, OP_BL_READ, OP_SK_INSERT, OP_SK_DELETE, OP_SK_READ,
    RSN_COUNTED, RSN_UNTRACKED, RSN_LISTED, RSN_CROSSING, RSN_REFUSED, RSN_REPORTED, RSN_NOT_COUNTED,
    REC_INSERT, REC_RELEASE, REC_OVERFLOW, RES_OK, RES_NOT_FOUND, FIELD_PORT, CAUSE_REL_EXPIRY, CAUSE_REL_REFRESH,
)
from shm_cycle import CycleModel
from stimfile import ScenarioBuilder, Stim, make_desc

TIME_BASE_NS = 0x0000_1234_5678_0000
MASK32 = 0xFFFFFFFF
RELEASE_MARGIN = 23


class ScenarioError(Exception):
    pass


def mode_word(v4_prefix24=0, v6_fold128=0, field=0, action=1):
    return v4_prefix24 | v6_fold128 << 1 | field << 2 | action << 4


class Source:
    def __init__(self, builder, addr, ipv4, junk=0):
        self.builder = builder
        self.addr = addr
        self.ipv4 = ipv4
        self.junk = junk

    def desc(self, dst, dst_port=80, protocol=6):
        return make_desc(self.addr, dst, self.ipv4, dst_port=dst_port, protocol=protocol, junk=self.junk)

    def key(self, v4_prefix24=0, v6_fold128=0):
        return self.builder.hasher.key(self.desc(0), v4_prefix24, v6_fold128)

    def sketch_set(self, wsalt=0, **mode):
        return self.builder.hasher.sketch_index(self.key(**mode), wsalt)[0]

    def bl_set(self, bsalt=0, **mode):
        return self.builder.hasher.blacklist_index(self.key(**mode), bsalt)

    def fingerprint(self, wsalt=0, **mode):
        return self.builder.hasher.sketch_index(self.key(**mode), wsalt)[1]

    def bit(self, dst, wsalt=0, field=0, dst_port=80, protocol=6):
        return self.builder.hasher.bit_index(self.desc(dst, dst_port, protocol), field, wsalt, 0)[0]

    def admitted(self, dst, wsalt=0, field=0, dst_port=80, protocol=6, **mode):
        desc = self.desc(dst, dst_port, protocol)
        return self.builder.hasher.bit_index(desc, field, wsalt, self.fingerprint(wsalt, **mode))[1]

    def admitted_addr(self, wsalt=0, field=0, **mode):
        while True:
            dst = self.builder.random_addr(self.ipv4)
            if self.admitted(dst, wsalt, field, **mode):
                return dst

    def distinct_dsts(self, count, wsalt=0, field=0, avoid=(), admitted=(0,), refused=(), **mode):
        """Destinations whose bitmap bits differ from each other and from avoid, admitted at the positions
        in admitted and not admitted at those in refused."""
        # an admitted destination sets one of the bits whose low three bits match the fingerprint
        if len(set(admitted)) > self.builder.prof.bm_bits // 8:
            raise ScenarioError("more admitted destinations of distinct bits than a key allows")
        used = set(avoid)
        out = []
        while len(out) < count:
            dst = self.builder.random_addr(self.ipv4)
            bit = self.bit(dst, wsalt, field)
            if bit in used:
                continue
            if len(out) in admitted and not self.admitted(dst, wsalt, field, **mode):
                continue
            if len(out) in refused and self.admitted(dst, wsalt, field, **mode):
                continue
            used.add(bit)
            out.append(dst)
        return out


class Builder(ScenarioBuilder):
    def __init__(self, name, profile, hasher, seed=1):
        self.name = name
        self.profile = profile
        self.prof = PROFILES[profile]
        self.hasher = hasher
        self.rng = random.Random(seed)
        super().__init__(Stim(profile))
        self.done = self.prof.init_done_cycle
        self.checks = []
        self.watch = ()
        self.keep_items = False

    # stimulus



    def configure(self, at=0, **shadow):
        for reg, value in shadow.items():
            self.write(reg.upper(), value, at)
        return self.write("CTRL", 1, at)

    def sw(self, op, key, at=0, arg=None, bitmap=None, key_hi=True):
        self.write("OP_KEY_LO", key & MASK32, at)
        if key_hi:
            self.write("OP_KEY_HI", key >> 32, at)
        if arg is not None:
            self.write("OP_ARG", arg, at)
        if bitmap is not None:
            for index in range(4):
                self.write(f"OP_BITMAP{index}", (bitmap >> (32 * index)) & MASK32, at)
        return self.write("OP_CMD", op, at)

    def sw_results(self, at=0, slot=False):
        regs = ["OP_STATUS", "OP_RES_EXPIRY"]
        if slot:
            regs += ["OP_RES_SLOT", "OP_RES_BITMAP0", "OP_RES_BITMAP1", "OP_RES_BITMAP2", "OP_RES_BITMAP3"]
        return self.reads(regs, at)

    # sources

    def random_addr(self, ipv4):
        if ipv4:
            return self.rng.getrandbits(32)
        return (0x2001 << 112) | self.rng.getrandbits(112)

    def source(self, ipv4=True, junk=True):
        addr = self.random_addr(ipv4)
        return Source(self, addr, ipv4, self.rng.getrandbits(136) if junk else 0)

    def find(self, condition, ipv4=True, limit=2_000_000):
        for _ in range(limit):
            src = self.source(ipv4)
            if condition(src):
                return src
        raise ScenarioError("no source meets the search condition")

    def partner(self, src, sketch=True, blacklist=True, wsalt=0, bsalt=0):
        """Another IPv4 source whose /32 key shares the chosen sets with src, by GF(2) elimination."""
        from shm_hash import KEY_ROT, rotl
        hasher = self.hasher
        sk_bits = self.prof.sk_set_bits if sketch else 0
        bl_bits = self.prof.bl_set_bits if blacklist else 0
        columns = []
        for bit in range(32):
            value = 0
            if sk_bits:
                value |= hasher.rem("P1", rotl(1 << bit, KEY_ROT[wsalt & 0xF], 64)) & ((1 << sk_bits) - 1)
            if bl_bits:
                value |= (hasher.rem("P4", rotl(1 << bit, KEY_ROT[bsalt & 0xF], 64)) & ((1 << bl_bits) - 1)) << sk_bits
            columns.append(value)
        # reduce, tracking which address bits make up each row
        rows = []
        kernel = []
        for bit, value in enumerate(columns):
            combo = 1 << bit
            for pivot, pivot_value, pivot_combo in rows:
                if value >> pivot & 1:
                    value ^= pivot_value
                    combo ^= pivot_combo
            if value:
                rows.append((value.bit_length() - 1, value, combo))
            else:
                kernel.append(combo)
        if not kernel:
            raise ScenarioError("no partner source exists")
        while True:
            diff = 0
            for combo in kernel:
                if self.rng.random() < 0.5:
                    diff ^= combo
            if diff:
                other = Source(self, src.addr ^ diff, True, self.rng.getrandbits(136))
                if other.key() != src.key():
                    return other

    # model runs

    def model(self):
        return CycleModel(self.prof, self.hasher, keep_items=self.keep_items, watch=self.watch)

    def probe(self, until=None):
        return self.model().run(self.stim.sorted_lines(), end=until)

    def check(self, condition, message):
        if not condition:
            raise ScenarioError(f"{self.name}: {message}")


# result helpers

def verdict_at(result, accept_cycle):
    if accept_cycle not in result.verdict_of:
        raise ScenarioError(f"no verdict for a header accepted in cycle {accept_cycle}")
    return result.verdict_of[accept_cycle][1]


def reason_of(verdict):
    return (verdict >> 2) & 0xF


def records(result, kind=None):
    out = [value for _, value in result.events]
    return [value for value in out if kind is None or value & 0xF == kind]


def record_key(value):
    return (value >> 32) & ((1 << 64) - 1)


def first_window_end(result, after):
    for cycle in result.trace["window_end"]:
        if cycle >= after:
            return cycle
    raise ScenarioError(f"no window end after cycle {after}")


def insert_release_pairs(result):
    """Every insert record must be followed by exactly one release of the same entry."""
    live = {}
    for value in records(result):
        kind = value & 0xF
        entry = (record_key(value), (value >> 16) & 0xFFFF, (value >> 8) & 3)
        if kind == REC_INSERT:
            if entry in live:
                return False
            live[entry] = True
        elif kind == REC_RELEASE:
            if entry not in live:
                return False
            del live[entry]
    return not live


def release_delays(result):
    """Cycles from the first cycle an entry reads as expired to the S9 write of the scan op that removes it.

    Only for entries written before their expiry and runs without a reset."""
    ticks = result.trace["tick"]
    visits = [(cycle, bl_set) for cycle, _, bl_set, _ in result.trace["scan"] if bl_set is not None]
    delays = []
    for value in records(result, REC_RELEASE):
        if (value >> 4) & 0xF != CAUSE_REL_EXPIRY:
            continue
        bl_set = (value >> 16) & 0xFFFF
        expired = ticks[(value >> 96) - 1] + 1
        visit = next(cycle for cycle, visited in visits if visited == bl_set and cycle >= expired)
        delays.append((expired, visit + 9 - expired))
    return delays


def check_release_bound(b, result, interval_at):
    """interval_at(first, last) is the largest scan interval in force over those cycles."""
    delays = release_delays(result)
    b.check(delays, "no release by a scan op")
    worst = max(delays, key=lambda entry: entry[1])
    worst_bound = 0
    for expired, delay in delays:
        bound = b.prof.bl_sets * interval_at(expired - 1, expired + delay) + RELEASE_MARGIN
        b.check(delay <= bound, f"entry expired in cycle {expired} released {delay} cycles later, bound {bound}")
        if (expired, delay) == worst:
            worst_bound = bound
    report = f"worst release delay {worst[1]} cycles, bound {worst_bound} ({len(delays)} scan releases)"
    b.note(report)
    print(f"{b.name}: {report}", flush=True)
    return delays


# scenarios

def stream(b, headers=5000, sources=300, scanners=12, threshold=20):
    b.note("one header per clock from a few hundred mixed sources with scanners crossing")
    b.time(0, TIME_BASE_NS, 3)
    b.ready(0, 1, 1)
    b.configure(threshold=threshold, mode=mode_word(action=2))
    pool = []
    for index in range(sources):
        src = b.source(ipv4=index % 3 != 0)
        if index < scanners:
            dsts = [b.random_addr(src.ipv4) for _ in range(threshold * 3)]
        else:
            dsts = [b.random_addr(src.ipv4) for _ in range(b.rng.randint(1, 8))]
        pool.append((src, dsts, index < scanners))
    protocols = [6, 17, 1, 132, 136, 58]
    position = [0] * sources
    start = b.done
    for offset in range(headers):
        index = b.rng.randrange(sources) if b.rng.random() < 0.8 else b.rng.randrange(scanners)
        src, dsts, scanner = pool[index]
        if scanner:
            dst = dsts[position[index] % len(dsts)]
            position[index] += 1
        else:
            dst = b.rng.choice(dsts)
        b.header(start + offset, src.desc(dst, b.rng.randrange(65536), b.rng.choice(protocols)))
    tail = start + headers + 40
    b.reads(["CNT_HEADERS", "CNT_PASS", "CNT_DROP", "CNT_INSERT", "BL_OCCUPANCY", "STATUS"], tail)

    def check(result):
        crossings = sum(1 for _, v in result.verdicts if reason_of(v) == RSN_CROSSING)
        listed = sum(1 for _, v in result.verdicts if reason_of(v) == RSN_LISTED)
        b.check(crossings >= scanners - 2, f"only {crossings} scanners crossed")
        b.check(listed > 100, "too few listed verdicts")
        b.check(result.accepts == list(range(start, start + headers)), "input stalled")
    b.checks.append(check)


def rollover(b, windows=12, threshold=28):
    b.note("one source every cycle across 1 ms window rollovers, its count restarts each window")
    ns_per_cycle = 40_000
    b.time(0, TIME_BASE_NS, ns_per_cycle)
    b.ready(0, 1, 1)
    b.configure(window_ms=1, threshold=threshold)
    src = b.source()
    dsts = src.distinct_dsts(30)
    start = b.done
    count = windows * 25
    # every window starts with a miss, so its first header goes to the admitted destination
    ends = set(b.probe(start + count).trace["window_end"])
    for offset in range(count):
        dst = dsts[0] if offset == 0 or start + offset - 1 in ends else dsts[offset % len(dsts)]
        b.header(start + offset, src.desc(dst))
    b.sw(OP_SK_READ, src.key(), at=start + count - 10)
    b.sw_results(start + count + 40, slot=True)

    def check(result):
        reasons = {reason_of(v) for _, v in result.verdicts}
        b.check(reasons == {RSN_COUNTED}, f"reasons {reasons}")
        ends = [c for c in result.trace["window_end"] if start <= c < start + count]
        b.check(len(ends) >= windows - 1, "too few window ends")
    b.checks.append(check)


def crossing_rollover(b, threshold=12):
    b.note("a crossing accepted in the window end cycle and a near crossing one cycle later")
    b.time(0, TIME_BASE_NS, 40_000)
    b.ready(0, 1, 1)
    b.configure(window_ms=1, threshold=threshold)
    end = first_window_end(b.probe(b.done + 200), b.done + 40)
    first = b.source()
    second = b.find(lambda s: s.sketch_set() != first.sketch_set())
    first_dsts = first.distinct_dsts(threshold + 4)
    second_dsts = second.distinct_dsts(2 * threshold + 2, admitted=(0, threshold - 1))
    for index in range(threshold):
        b.header(end - 2 * (threshold - 1) + 2 * index, first.desc(first_dsts[index]))
    for index in range(threshold + 2):
        b.header(end - 2 * (threshold - 1) + 2 * index + 1, second.desc(second_dsts[index]))
    for index in range(threshold - 1):
        b.header(end + 6 + index, second.desc(second_dsts[threshold + 2 + index]))
    b.header(end + 3 * threshold + 6, first.desc(first_dsts[threshold]))

    def check(result):
        b.check(end in result.trace["window_end"], "window end moved")
        b.check(reason_of(verdict_at(result, end)) == RSN_CROSSING, "no crossing in the window end cycle")
        b.check(reason_of(verdict_at(result, end + 1)) == RSN_COUNTED, "second source crossed across windows")
        b.check(reason_of(verdict_at(result, end + 14)) == RSN_CROSSING, "second source did not cross in the new window")
    b.checks.append(check)


def behind_crossing(b, threshold=10):
    b.note("headers of the crossing source and of a source in the same sets right behind a crossing")
    b.time(0, TIME_BASE_NS, 3)
    b.ready(0, 1, 1)
    b.configure(threshold=threshold, mode=mode_word(action=3))
    first = b.source()
    second = b.partner(first)
    first_dsts = first.distinct_dsts(threshold + 6)
    second_dsts = second.distinct_dsts(threshold + 6)
    start = b.done + 10
    cycle = start
    for index in range(threshold - 1):
        b.header(cycle, first.desc(first_dsts[index]))
        b.header(cycle + 1, second.desc(second_dsts[index]))
        cycle += 2
    crossing = cycle
    b.header(cycle, first.desc(first_dsts[threshold - 1]))
    b.header(cycle + 1, second.desc(second_dsts[threshold - 1]))
    for index in range(12):
        b.header(cycle + 2 + index, first.desc(first_dsts[index % (threshold + 6)]))
    for index in range(6):
        b.header(cycle + 14 + index, second.desc(second_dsts[index]))
    b.reads(["BL_OCCUPANCY", "CNT_INSERT", "CNT_MIRROR"], cycle + 60)

    def check(result):
        b.check(reason_of(verdict_at(result, crossing)) == RSN_CROSSING, "first source did not cross")
        b.check(reason_of(verdict_at(result, crossing + 1)) == RSN_CROSSING, "second source did not cross")
        for offset in range(2, 20):
            b.check(reason_of(verdict_at(result, crossing + offset)) == RSN_LISTED, f"header +{offset} not listed")
    b.checks.append(check)


def full_set(b, threshold=8):
    b.note("inserts into a set with a free way, an expired way and four live entries")
    b.time(0, TIME_BASE_NS, 50_000)
    b.ready(0, 1, 1)
    b.configure(threshold=threshold, block_ms=1000)
    # a set the scanner will not reach during the test
    base = b.find(lambda s: s.bl_set() >= b.prof.bl_sets // 2)
    target = base.bl_set()
    same = [b.find(lambda s: s.bl_set() == target) for _ in range(7)]
    other = b.find(lambda s: s.bl_set() != target)
    fillers = [base] + same[:3]
    scanner_a, scanner_b, spare = same[3], same[4], same[5]
    cycle = b.done
    for src in fillers[1:]:
        cycle = b.sw(OP_BL_INSERT, src.key(), cycle, arg=0) + 16
    cycle = b.sw(OP_BL_INSERT, fillers[0].key(), cycle, arg=3) + 16
    b.sw_results(cycle)
    cycle += 10
    dsts_a = scanner_a.distinct_dsts(threshold + 2)
    for index in range(threshold):
        b.header(cycle + index, scanner_a.desc(dsts_a[index]))
    refused = cycle + threshold - 1
    b.header(cycle + threshold + 5, scanner_a.desc(dsts_a[threshold]))
    reported = cycle + threshold + 5
    # wait for the short entry to expire (3 ms is 60 cycles)
    retry = cycle + threshold + 100
    b.header(retry, scanner_a.desc(dsts_a[threshold + 1]))
    cycle = retry + 20
    dsts_b = scanner_b.distinct_dsts(threshold + 1)
    for index in range(threshold):
        b.header(cycle + index, scanner_b.desc(dsts_b[index]))
    refused_b = cycle + threshold - 1
    cycle += threshold + 20
    cycle = b.sw(OP_BL_INSERT, spare.key(), cycle) + 16
    b.sw_results(cycle)
    cycle = b.sw(OP_BL_DELETE, fillers[1].key(), cycle + 4) + 16
    b.header(cycle, scanner_b.desc(dsts_b[threshold]))
    retry_b = cycle
    dsts_o = other.distinct_dsts(threshold)
    for index in range(threshold):
        b.header(cycle + 10 + index, other.desc(dsts_o[index]))
    free_way = cycle + 10 + threshold - 1
    b.reads(["BL_OCCUPANCY", "CNT_OVERFLOW", "CNT_INSERT", "CNT_RELEASE"], cycle + 60)

    def check(result):
        b.check(reason_of(verdict_at(result, refused)) == RSN_REFUSED, "crossing into a full set not refused")
        b.check(reason_of(verdict_at(result, reported)) == RSN_REPORTED, "reported slot not quietly refused")
        b.check(reason_of(verdict_at(result, retry)) == RSN_CROSSING, "retry into an expired way failed")
        b.check(reason_of(verdict_at(result, refused_b)) == RSN_REFUSED, "second crossing not refused")
        b.check(reason_of(verdict_at(result, retry_b)) == RSN_CROSSING, "retry after delete failed")
        b.check(reason_of(verdict_at(result, free_way)) == RSN_CROSSING, "insert into a free way failed")
        kinds = [(v & 0xF, (v >> 4) & 0xF) for v in records(result)]
        b.check((REC_RELEASE, 2) in kinds and (REC_OVERFLOW, 0) in kinds, "record causes missing")
    b.checks.append(check)


def twice_in_flight(b, threshold=8):
    b.note("a key inserted by software while its crossing insert is in flight, and the reverse")
    b.time(0, TIME_BASE_NS, 50_000)
    b.ready(0, 1, 1)
    b.configure(threshold=threshold)
    first = b.source()
    second = b.find(lambda s: s.bl_set() == first.bl_set())
    third = b.source()
    filler = b.find(lambda s: s.bl_set() != first.bl_set())
    start = b.done + 40
    dsts = first.distinct_dsts(threshold + 4)
    # the op waits behind continuous traffic and takes the gap right behind the crossing
    b.sw(OP_BL_INSERT, first.key(), at=start - 30)
    for index in range(threshold):
        b.header(start + index, first.desc(dsts[index]))
    for index in range(30):
        b.header(start - 30 + index, filler.desc(0x0A000000 + index % 3))
    crossing = start + threshold - 1
    gap = crossing + 1
    for index in range(4):
        b.header(gap + 1 + index, first.desc(dsts[threshold + index]))
    b.sw_results(gap + 30)
    # software insert first, then a header that would cross right behind it
    dsts2 = second.distinct_dsts(threshold)
    cycle = gap + 60
    for index in range(threshold - 1):
        b.header(cycle + index, second.desc(dsts2[index]))
    cycle += threshold - 1
    for index in range(30):
        b.header(cycle + index, filler.desc(0x0A000000 + index % 3))
    b.sw(OP_BL_INSERT, second.key(), at=cycle)
    gap2 = cycle + 30
    b.header(gap2 + 1, second.desc(dsts2[threshold - 1]))
    # refresh of an expired entry by a crossing header
    cycle = gap2 + 60
    b.sw(OP_BL_INSERT, third.key(), at=cycle, arg=2)
    cycle += 120
    dsts3 = third.distinct_dsts(threshold + 2)
    for index in range(threshold):
        b.header(cycle + index, third.desc(dsts3[index]))
    refresh = cycle + threshold - 1
    b.reads(["BL_OCCUPANCY", "CNT_INSERT", "CNT_RELEASE"], cycle + 60)

    def check(result):
        b.check(gap in result.trace["sw"], f"software insert not placed in cycle {gap}")
        b.check(reason_of(verdict_at(result, crossing)) == RSN_CROSSING, "no crossing")
        b.check(reason_of(verdict_at(result, gap2 + 1)) == RSN_LISTED, "header behind the software insert not listed")
        b.check(reason_of(verdict_at(result, refresh)) == RSN_CROSSING, "refresh crossing failed")
        keys = [record_key(v) for v in records(result, REC_INSERT)]
        b.check(keys.count(first.key()) == 1, "key inserted twice")
    b.checks.append(check)


def two_scanners(b, threshold=16):
    b.note("two scanners and a benign source sharing one sketch set")
    b.time(0, TIME_BASE_NS, 3)
    b.ready(0, 1, 1)
    b.configure(threshold=threshold)
    benign = b.source()
    target = benign.sketch_set()
    first = b.partner(benign, blacklist=False)
    second = b.partner(benign, blacklist=False)
    benign_dsts = [b.random_addr(True) for _ in range(4)]
    dsts1 = [b.random_addr(True) for _ in range(200)]
    dsts2 = [b.random_addr(True) for _ in range(200)]
    cycle = b.done + 5
    for index in range(400):
        who = index % 3
        if who == 0:
            b.header(cycle + index, first.desc(dsts1[(index // 3) % 200]))
        elif who == 1:
            b.header(cycle + index, benign.desc(benign_dsts[index % 4]))
        else:
            b.header(cycle + index, second.desc(dsts2[(index // 3) % 200]))

    def check(result):
        crossings = [c for c, (_, v) in zip(result.accepts, result.verdicts) if reason_of(v) == RSN_CROSSING]
        b.check(len(crossings) == 2, f"{len(crossings)} crossings")
        b.check(not any(reason_of(v) in (RSN_REFUSED,) for _, v in result.verdicts), "refusal")
    b.checks.append(check)


def bit_already_set(b, threshold=8):
    b.note("a source repeating destinations and hitting set bits crosses at its threshold-th distinct bit")
    b.time(0, TIME_BASE_NS, 3)
    b.ready(0, 1, 1)
    b.configure(threshold=threshold)
    src = b.source()
    dsts = src.distinct_dsts(threshold + 2)
    twin = None
    while twin is None:
        candidate = b.random_addr(True)
        if candidate not in dsts and src.bit(candidate) == src.bit(dsts[1]):
            twin = candidate
    pattern = [dsts[0], dsts[0], dsts[1], dsts[0], twin, dsts[2], twin, dsts[1], dsts[3]]
    cycle = b.done + 5
    for index, dst in enumerate(pattern):
        b.header(cycle + index, src.desc(dst))
    b.sw(OP_SK_READ, src.key(), at=cycle)
    b.sw_results(cycle + 60, slot=True)
    cycle += 100
    for index, dst in enumerate(dsts[4:threshold] + [twin, dsts[0], dsts[threshold]]):
        b.header(cycle + index, src.desc(dst))
    crossing = cycle + threshold - 4 - 1

    def check(result):
        b.check(reason_of(verdict_at(result, crossing)) == RSN_CROSSING, "crossing not at the threshold-th bit")
    b.checks.append(check)


def commit_atomic(b):
    b.note("commits against one header per clock: threshold and action, key mode at a tick, field flips")
    b.time(0, TIME_BASE_NS, 50_000)
    b.ready(0, 1, 1)
    b.configure(threshold=30, window_ms=50)
    sources = [b.source(ipv4=i % 4 != 3) for i in range(24)]
    near = sources[0]
    near_dsts = near.distinct_dsts(20)
    start = b.done + 20
    length = 1200
    protocols = [6, 17, 1]
    for offset in range(length):
        if offset < 120 and offset % 6 == 0:
            desc = near.desc(near_dsts[(offset // 6) % 20])
        else:
            src = b.rng.choice(sources[1:])
            desc = src.desc(b.rng.getrandbits(32) if src.ipv4 else b.random_addr(False),
                            b.rng.randrange(1024), b.rng.choice(protocols))
        b.header(start + offset, desc)
    # threshold and action while the near source holds 20 bits
    commit1 = b.configure(at=start + 130, threshold=10, mode=mode_word(action=2))
    b.reads(["STATUS", "ACTIVE_THRESHOLD", "ACTIVE_MODE"], commit1)
    b.header(start + length + 5, near.desc(near_dsts[0]))
    # key mode change waits for a tick
    commit2 = b.configure(at=start + 300, mode=mode_word(v4_prefix24=1, action=2))
    b.reads(["STATUS", "ACTIVE_MODE", "STATUS"], commit2 + 1)
    b.write("CTRL", 1, commit2 + 2)
    # counted field flips, one per tick
    cycle = start + 400
    for field in (1, 2, 0, 1, 2):
        cycle = b.configure(at=cycle, mode=mode_word(v4_prefix24=1, field=field, action=3)) + 40
        b.reads(["ACTIVE_MODE", "EPOCH"], cycle - 4)
    b.configure(at=cycle, block_ms=500, scan_interval=8)
    b.reads(["ACTIVE_BLOCK_MS", "ACTIVE_SCAN_INTERVAL", "EPOCH", "CNT_HEADERS"], start + length + 100)

    def check(result):
        b.check(len(result.trace["commit"]) == 9, f"{len(result.trace['commit'])} commits applied")
        late = result.trace["commit"][2:8]
        b.check(all(c in result.trace["tick"] for c in late), "mode commit off a tick")
    b.checks.append(check)


def wsalt_boundary(b, threshold=10):
    b.note("a staged window salt takes effect at a window end with one source sending every cycle")
    b.time(0, TIME_BASE_NS, 40_000)
    b.ready(0, 1, 1)
    b.configure(window_ms=1, threshold=threshold)
    salt = 0x9E3779B97F4A7C15
    stage_at = b.done + 30
    b.write("WSALT_LO", salt & MASK32, stage_at)
    b.write("WSALT_HI", salt >> 32, stage_at)
    staged = b.write("CTRL", 2, stage_at)
    b.read("STATUS", staged + 1)
    end = first_window_end(b.probe(staged + 200), staged + 1)
    src = b.source()
    old = src.distinct_dsts(threshold)
    new = src.distinct_dsts(3 * threshold, wsalt=salt)
    start = end - threshold + 1
    for index in range(threshold):
        b.header(start + index, src.desc(old[index]))
    for index in range(40):
        b.header(end + 1 + index, src.desc(new[index % len(new)]))
    b.reads(["STATUS", "EPOCH"], end + 2)

    def check(result):
        b.check(end in result.trace["wsalt_flip"], "salt did not flip at the expected window end")
        b.check(reason_of(verdict_at(result, end)) == RSN_CROSSING, "old-window crossing lost")
    b.checks.append(check)


def bsalt_race(b, threshold=8):
    b.note("a blacklist salt write while a crossing insert is in flight")
    b.time(0, TIME_BASE_NS, 3)
    b.ready(0, 1, 1)
    b.configure(threshold=threshold)
    b.write("BSALT_HI", 0x0BADC0DE, b.done)
    b.read("BSALT_GEN", b.done + 4)
    src = b.source()
    dsts = src.distinct_dsts(threshold + 8)
    start = b.done + 20
    for index in range(threshold):
        b.header(start + index, src.desc(dsts[index]))
    crossing = start + threshold - 1
    salt_write = b.write("BSALT_LO", 0x13572468, crossing + 3)
    for index in range(8):
        b.header(crossing + 1 + index, src.desc(dsts[threshold + index]))
    b.header(crossing + 30, src.desc(dsts[0]))
    b.header(crossing + 31, src.desc(dsts[1]))
    b.reads(["BSALT_GEN", "BSALT_LO", "BSALT_HI", "BL_OCCUPANCY"], crossing + 60)
    b.write("BSALT_LO", 1, crossing + 80)
    b.read("BSALT_GEN", crossing + 84)

    def check(result):
        b.check(reason_of(verdict_at(result, crossing)) == RSN_REFUSED, "stale insert not refused")
        for cycle in range(crossing + 1, salt_write + 1):
            b.check(reason_of(verdict_at(result, cycle)) == RSN_REPORTED, "old generation retry not refused")
        b.check(reason_of(verdict_at(result, salt_write + 1)) == RSN_CROSSING, "retry under the new salt failed")
        b.check(reason_of(verdict_at(result, crossing + 31)) == RSN_LISTED, "source not listed after retry")
        b.check(salt_write == crossing + 3, "salt write moved")
    b.checks.append(check)


def bsalt_store(b, threshold=4):
    b.note("blacklist salt writes one cycle before, in and one cycle after the S8 decision of a crossing insert")
    b.time(0, TIME_BASE_NS, 3)
    b.ready(0, 1, 1)
    b.configure(threshold=threshold)
    early = b.source()
    same = b.find(lambda s: s.sketch_set() != early.sketch_set())
    late = b.find(lambda s: s.sketch_set() not in (early.sketch_set(), same.sketch_set()))
    b.check(len({early.key(), same.key(), late.key()}) == 3, "keys not distinct")
    gap = 60
    starts = [b.done + 40, b.done + 40 + gap, b.done + 40 + 3 * gap]
    sources = [early, same, late]
    dsts = [src.distinct_dsts(threshold + 4) for src in sources]
    for src, start, chosen in zip(sources, starts, dsts):
        for index in range(threshold):
            b.header(start + index, src.desc(chosen[index]))

    # crossing acceptance taken from the model, writes timed against its S8 cycle
    probe = b.probe(starts[-1] + 200)
    crossings = [probe.accepts[probe.accepts.index(start) + threshold - 1] for start in starts]
    decide = [cycle + b.prof.decide_stage for cycle in crossings]
    salts = [0x5A17_0001, 0x5A17_0002, 0x5A17_0003]
    status = ["BSALT_GEN", "BSALT_LO", "BSALT_HI", "BL_OCCUPANCY", "CNT_INSERT", "CNT_OVERFLOW"]
    writes = [b.write("BSALT_LO", salts[0], decide[0] - 1)]
    b.reads(status, writes[0] + 20)
    writes.append(b.write("BSALT_LO", salts[1], decide[1]))
    b.reads(status, writes[1] + 20)

    # later headers of the stored source
    listed = [crossings[1] + 30 + offset for offset in range(4)]
    for offset, cycle in enumerate(listed):
        b.header(cycle, same.desc(dsts[1][threshold + offset]))

    # empty the blacklist again ahead of the third crossing
    delete = b.sw(OP_BL_DELETE, same.key(), at=crossings[1] + 50)
    b.sw_results(delete + 20)
    b.read("BL_OCCUPANCY", delete + 30)

    # occupancy on both sides of its change, then the late write
    b.read("BL_OCCUPANCY", decide[2] - 1)
    b.read("BL_OCCUPANCY", decide[2] + 1)
    writes.append(b.write("BSALT_HI", salts[2], decide[2] + 1))
    b.reads(status, writes[2] + 20)
    b.check(writes == [decide[0] - 1, decide[1], decide[2] + 1], "salt write not placed at its cycle")

    def check(result):
        b.check([result.accepts[result.accepts.index(start) + threshold - 1] for start in starts] == crossings,
                "crossing moved")
        b.check(result.trace["sw"] and result.trace["sw"][0] < starts[2] - 10, "delete too late")
        responses = {entry[1]: entry[2] for entry in result.axi if entry[0] == "B"}
        b.check([responses[write + 1] for write in writes] == [0, 2, 2], "salt write responses")
        gens = [read_value(result, write + 20) for write in writes]
        b.check(gens == [1, 1, 1], f"generation reads {gens}")
        b.check(read_value(result, writes[1] + 22) == salts[0], "refused write changed the salt")
        b.check(read_value(result, writes[2] + 24) == 0, "refused write changed the high salt")
        b.check(read_value(result, delete + 30) == 0, "blacklist not empty after the delete")
        occupancy = [read_value(result, decide[2] - 1), read_value(result, decide[2] + 1)]
        b.check(occupancy == [0, 1], f"occupancy around the late decision {occupancy}")
        verdicts = [reason_of(verdict_at(result, cycle)) for cycle in crossings]
        b.check(verdicts == [RSN_REFUSED, RSN_CROSSING, RSN_CROSSING], f"crossing reasons {verdicts}")
        for cycle in listed:
            b.check(reason_of(verdict_at(result, cycle)) == RSN_LISTED, f"header in cycle {cycle} not listed")
        fields = [record_fields(value) for value in records(result)]
        b.check([(f["kind"], f["cause"], f["key"]) for f in fields] == [
            (REC_OVERFLOW, 1, early.key()), (REC_INSERT, 0, same.key()), (REC_RELEASE, 3, same.key()),
            (REC_INSERT, 0, late.key())], "record sequence")
        b.check(fields[1]["set"] == same.bl_set(salts[0]), "entry not stored under the salt in force")
    b.checks.append(check)


def sw_interleave(b, threshold=8):
    b.note("software ops on the key and set of live traffic, a delete while the key's insert is in flight")
    b.time(0, TIME_BASE_NS, 3)
    b.ready(0, 1, 1)
    b.configure(threshold=threshold)
    src = b.source()
    neighbour = b.partner(src)
    dsts = src.distinct_dsts(3 * threshold, admitted=(0, threshold + 1))
    ndsts = neighbour.distinct_dsts(threshold)
    start = b.done + 40
    b.sw(OP_BL_DELETE, src.key(), at=start - 20)
    for index in range(threshold + 1):
        b.header(start + index, src.desc(dsts[index]))
    for index in range(20):
        b.header(start - 20 + index, neighbour.desc(ndsts[index % 3]))
    crossing = start + threshold - 1
    gap = start + threshold + 1
    for index in range(12):
        b.header(gap + 1 + index, src.desc(dsts[threshold + 1 + index]))
    cycle = gap + 40
    b.sw_results(cycle)
    # read, insert, read around the same source's traffic
    cycle = b.sw(OP_BL_READ, src.key(), cycle + 4)
    b.sw_results(cycle + 20)
    cycle = b.sw(OP_BL_INSERT, src.key(), cycle + 30, arg=100)
    for index in range(4):
        b.header(cycle + 1 + index, neighbour.desc(ndsts[index]))
    b.header(cycle + 12, src.desc(dsts[0]))
    b.sw_results(cycle + 20)
    cycle = b.sw(OP_BL_READ, src.key(), cycle + 30)
    b.sw_results(cycle + 20)
    # sketch ops on the neighbour's slot between its headers
    cycle = b.sw(OP_SK_READ, neighbour.key(), cycle + 30)
    b.sw_results(cycle + 20, slot=True)
    bitmap = 0
    for bit in range(threshold - 2):
        bitmap |= 1 << ((bit * 7 + 3) % b.prof.bm_bits)
    cycle = b.sw(OP_SK_INSERT, neighbour.key(), cycle + 40, bitmap=bitmap)
    b.sw_results(cycle + 20)
    for index in range(threshold):
        b.header(cycle + 30 + index, neighbour.desc(ndsts[index]))
    cycle = b.sw(OP_SK_DELETE, neighbour.key(), cycle + 60)
    b.sw_results(cycle + 20)
    cycle = b.sw(OP_SK_READ, neighbour.key(), cycle + 30)
    b.sw_results(cycle + 20, slot=True)
    b.reads(["BL_OCCUPANCY", "CNT_INSERT", "CNT_RELEASE"], cycle + 40)

    def check(result):
        b.check(gap in result.trace["sw"], f"delete not placed in cycle {gap}")
        b.check(reason_of(verdict_at(result, crossing)) == RSN_CROSSING, "no crossing")
        b.check(reason_of(verdict_at(result, crossing + 1)) == RSN_LISTED, "header before the delete not listed")
        b.check(reason_of(verdict_at(result, gap + 1)) == RSN_COUNTED, "header after the delete not counted")
    b.checks.append(check)


def release(b, threshold=6):
    b.note("timed release within the scan period and one release record per insert")
    b.time(0, TIME_BASE_NS, 50_000)
    b.ready(0, 1, 1)
    b.configure(threshold=threshold, block_ms=5, scan_interval=4)
    cycle = b.done + 10
    scanners = [b.source(ipv4=i % 2 == 0) for i in range(6)]
    crossings = []
    for src in scanners:
        dsts = src.distinct_dsts(threshold)
        for index in range(threshold):
            b.header(cycle + index, src.desc(dsts[index]))
        crossings.append(cycle + threshold - 1)
        cycle += 37
    first = scanners[0]
    probe = b.probe()
    ticks = probe.trace["tick"]
    cross_ms = sum(1 for t in ticks if t < crossings[0])
    expiry_ms = cross_ms + 5
    # headers one cycle before and one cycle after the expiry tick
    expiry_tick = ticks[expiry_ms - 1]
    extra = first.distinct_dsts(threshold + 2)
    b.header(expiry_tick, first.desc(extra[threshold]))
    b.header(expiry_tick + 1, first.desc(extra[threshold + 1]))
    b.sw(OP_BL_INSERT, b.source().key(), at=cycle + 20, arg=3)
    b.sw(OP_BL_INSERT, b.source().key(), at=cycle + 60, arg=7)
    tail = cycle + 4 * b.prof.bl_sets + 800
    b.reads(["CNT_INSERT", "CNT_RELEASE", "BL_OCCUPANCY", "CNT_EVT_LOSS"], tail)

    def check(result):
        b.check(reason_of(verdict_at(result, expiry_tick)) == RSN_LISTED, "entry stopped blocking early")
        b.check(reason_of(verdict_at(result, expiry_tick + 1)) != RSN_LISTED, "entry blocked after expiry")
        b.check(insert_release_pairs(result), "insert without exactly one release")
        b.check(len(records(result, REC_INSERT)) == 8, "insert count")
        check_release_bound(b, result, lambda first, last: 4)
    b.checks.append(check)


def expire_4096(b):
    b.note("4,096 entries inserted by software expire in one millisecond, scan interval 4")
    b.time(0, TIME_BASE_NS, 3)
    b.ready(0, 1, 1)
    b.configure(block_ms=2, scan_interval=4)
    sets = b.prof.bl_sets
    per_set = {index: [] for index in range(sets)}
    filled = 0
    while filled < sets * b.prof.bl_ways:
        addr = b.rng.getrandbits(32)
        key = (0x0001 << 48) | addr
        index = b.hasher.blacklist_index(key, 0)
        if len(per_set[index]) < b.prof.bl_ways and key not in per_set[index]:
            per_set[index].append(key)
            filled += 1
    keys = [per_set[index][way] for way in range(b.prof.bl_ways) for index in range(sets)]
    b.write("OP_KEY_HI", keys[0] >> 32, b.done)
    cycle = b.done + 4
    for key in keys:
        b.write("OP_KEY_LO", key & MASK32, cycle)
        b.write("OP_CMD", OP_BL_INSERT, cycle + 2)
        cycle += 13
    fill_end = cycle
    b.read("BL_OCCUPANCY", fill_end + 20)
    b.time(fill_end + 30, TIME_BASE_NS + 3 * (fill_end + 30), 100_000)
    tail = fill_end + 30 + 4 * sets * 2 + 600
    b.reads(["CNT_RELEASE", "CNT_EVT_LOSS", "BL_OCCUPANCY", "STICKY", "CNT_INSERT"], tail)

    def check(result):
        b.check(len(result.trace["sw"]) == len(keys), "software op count")
        b.check(len(records(result, REC_RELEASE)) == len(keys), "release count")
        b.check(insert_release_pairs(result), "insert without exactly one release")
        check_release_bound(b, result, lambda first, last: 4)
    b.checks.append(check)


def time_wrap(b):
    b.note("the time bus wraps, steps back 10 s, steps forward 5 s and jumps exactly 1 ms")
    inc = 50_000
    start_ns = (1 << 64) - (b.done + 300) * inc
    b.time(0, start_ns, inc)
    b.ready(0, 1, 1)
    b.configure(threshold=6, window_ms=3, block_ms=20)
    src = b.source()
    dsts = src.distinct_dsts(12)
    cycle = b.done + 20
    for index in range(6):
        b.header(cycle + index, src.desc(dsts[index]))
    b.reads(["MS_NOW", "EPOCH"], b.done + 200)
    for index in range(20):
        b.header(b.done + 290 + 20 * index, src.desc(dsts[6 + index % 6]))
    b.reads(["MS_NOW", "EPOCH", "CNT_TIME_STEP"], b.done + 420)
    back = b.done + 700
    back_ns = (start_ns + back * inc - 10_000_000_000)
    b.time(back, back_ns, inc)
    b.reads(["MS_NOW", "CNT_TIME_STEP", "STICKY"], back + 2)
    fwd = back + 200
    fwd_ns = back_ns + 200 * inc + 5_000_000_000
    b.time(fwd, fwd_ns, inc)
    jump = fwd + 200
    jump_ns = fwd_ns + 199 * inc + 1_000_000
    b.time(jump, jump_ns, inc)
    b.reads(["MS_NOW", "EPOCH", "CNT_TIME_STEP", "STICKY"], jump + 3)
    b.write("STICKY", 4, jump + 10)
    b.reads(["STICKY", "MS_NOW"], jump + 14)
    for index in range(8):
        b.header(jump + 20 + 40 * index, src.desc(dsts[index]))

    def check(result):
        b.check(len(result.trace["step"]) == 2, f"{len(result.trace['step'])} steps")
        b.check(jump in result.trace["tick"], "exact 1 ms jump did not tick")
    b.checks.append(check)


def starve_formal(b):
    b.note("scan ops starved for more than 256 windows at the formal size, stamps would alias")
    b.time(0, TIME_BASE_NS, 50_000)
    b.ready(0, 1, 1)
    b.configure(window_ms=1, scan_interval=4)
    target = b.source()
    victim_set = target.sketch_set()
    fillers = [b.find(lambda s: s.sketch_set() != victim_set) for _ in range(3)]
    dsts = target.distinct_dsts(b.prof.threshold_reset, admitted=(0, b.prof.threshold_reset - 1))
    probe = b.probe(b.done + 200)
    start = first_window_end(probe, b.done + 40) + 1
    for index in range(b.prof.threshold_reset - 1):
        b.header(start + index, target.desc(dsts[index]))
    windows = 256
    period = 20
    fill_start = start + b.prof.threshold_reset - 1
    fill_end = start + windows * period + 2 * period
    for cycle in range(fill_start, fill_end):
        src = fillers[cycle % 3]
        b.header(cycle, src.desc(0x0A000001))
    probe = b.probe()
    epoch_start = sum(1 for c in probe.trace["window_end"] if c < start)
    ends = probe.trace["window_end"]
    aliased = ends[epoch_start + windows - 1] + 1
    b.check(aliased < fill_end, "traffic too short for the alias window")
    # the target's header replaces the filler of that cycle, so its verdict is the one checked
    b.stim.lines = [line for line in b.stim.lines if not (line[0] == "H" and line[1] == aliased)]
    b.header(aliased, target.desc(dsts[-1]))
    b.reads(["STICKY", "CNT_SCAN_WAIT", "EPOCH"], fill_end + 2)
    b.write("STICKY", 2, fill_end + 300)
    b.reads(["STICKY"], fill_end + 304)

    def check(result):
        b.check(reason_of(verdict_at(result, aliased)) == RSN_COUNTED, "aliased slot seen")
    b.checks.append(check)


def event_loss(b, threshold=4, scanners=80):
    b.note("event loss with the collector stalled, loss count and sticky flag read back")
    b.time(0, TIME_BASE_NS, 3)
    b.ready(0, 1, 0)
    b.configure(threshold=threshold)
    cycle = b.done + 10
    crossings = []
    for _ in range(scanners):
        src = b.source()
        dsts = src.distinct_dsts(threshold)
        for index in range(threshold):
            b.header(cycle + index, src.desc(dsts[index]))
        crossings.append(cycle + threshold - 1)
        cycle += threshold
    # clear in the cycle of a loss keeps the flag
    loss_cycle = crossings[-1] + 9
    cleared = b.write("STICKY", 1, loss_cycle)
    b.read("STICKY", loss_cycle + 1)
    b.sw(OP_BL_READ, b.source().key(), at=cycle + 20)
    b.reads(["OP_STATUS", "CNT_EVT_LOSS", "STICKY", "CNT_INSERT"], cycle + 60)
    b.ready(cycle + 200, event=1)
    b.reads(["OP_STATUS", "CNT_EVT_LOSS", "STICKY"], cycle + 400)
    b.write("STICKY", 1, cycle + 410)
    b.reads(["STICKY", "CNT_EVT_LOSS"], cycle + 414)

    def check(result):
        inserts = len(records(result, REC_INSERT))
        b.check(inserts == 64, f"{inserts} records delivered")
        b.check(cleared == loss_cycle, "sticky clear moved off the loss cycle")
    b.checks.append(check)


def verdict_backpressure(b):
    b.note("verdict ready drops in back-to-back traffic, the input closes until the FIFO drains")
    b.time(0, TIME_BASE_NS, 3)
    b.ready(0, 1, 1)
    b.configure(threshold=12)
    sources = [b.source(ipv4=i % 2 == 0) for i in range(40)]
    start = b.done + 5
    for offset in range(600):
        src = b.rng.choice(sources)
        b.header(start + offset, src.desc(b.random_addr(src.ipv4)))
    b.ready(start + 20, verdict=0)
    b.ready(start + 30, verdict=1)
    b.ready(start + 100, verdict=0)
    b.ready(start + 101, verdict=1)
    for index in range(30):
        b.ready(start + 200 + 7 * index, verdict=0)
        b.ready(start + 203 + 7 * index, verdict=1)
    b.ready(start + 500, verdict=0)
    b.ready(start + 560, verdict=1)

    def check(result):
        latencies = {v - a for a, (v, _) in zip(result.accepts, result.verdicts)}
        b.check(max(latencies) > 11, "backpressure had no effect")
        b.check(result.verdicts[-1][0] - result.accepts[-1] == 11, "latency did not return to 11")
    b.checks.append(check)


def reset_mid(b, threshold=6):
    b.note("reset in mid-traffic, then a header, a write and a read in the first cycle after reset")
    b.time(0, TIME_BASE_NS, 3)
    b.ready(0, 1, 1)
    b.configure(threshold=threshold, mode=mode_word(action=2))
    sources = [b.source() for _ in range(10)]
    start = b.done + 5
    reset_at = start + 290
    for offset in range(291):
        src = sources[offset % 10]
        b.header(start + offset, src.desc(b.random_addr(True)))
    b.sw(OP_BL_READ, sources[0].key(), at=reset_at - 12)
    b.stim.rst(reset_at, 6)
    first = reset_at + 6
    b.wnext = b.rnext = first
    b.header(first, sources[0].desc(1))
    b.write("THRESHOLD", 3, first)
    b.read("STATUS", first)
    b.reads(["THRESHOLD", "CNT_HEADERS", "ACTIVE_MODE", "OP_STATUS", "BL_OCCUPANCY"])
    b.configure(at=first + 20)
    done = first + b.prof.init_done_cycle
    dsts = sources[1].distinct_dsts(3)
    for index in range(3):
        b.header(done + 2 + index, sources[1].desc(dsts[index]))
    b.reads(["STATUS", "CNT_HEADERS", "CNT_INSERT"], done + 40)

    def check(result):
        b.check(first + b.prof.init_done_cycle in result.accepts, "first header after reset not accepted at init done")
        b.check(reason_of(verdict_at(result, done + 4)) == RSN_CROSSING, "no crossing after reset")
    b.checks.append(check)


def regmap(b):
    b.note("reset values, access types and every refusal of the register map")
    b.time(0, TIME_BASE_NS, 3)
    b.ready(0, 1, 1)
    names = sorted(REG, key=lambda name: REG[name])
    b.reads(names, 0)
    for addr in (0x024, 0x044, 0x064, 0x0AC, 0x0C0, 0x138, 0xFFC):
        b.read(addr)
    # read only and unmapped writes
    for name in names:
        if name in ("ID", "STATUS", "BSALT_GEN", "OP_STATUS", "OP_RES_EXPIRY", "OP_RES_SLOT", "EPOCH", "MS_NOW",
                    "BL_OCCUPANCY") or name.startswith(("ACTIVE_", "CNT_", "OP_RES_BITMAP")):
            b.write(name, 0x5A5A5A5A)
    for addr in (0x024, 0x138, 0xFFC):
        b.write(addr, 1)
    # partial strobes
    for strb in (0x1, 0x7, 0xE, 0x0):
        b.write("THRESHOLD", 9, strb=strb)
    # ranges
    for reg, bad, good in (("WINDOW_MS", (0, 60001), (1, 60000)),
                           ("THRESHOLD", (0, b.prof.bm_bits + 1), (1, b.prof.bm_bits)),
                           ("BLOCK_MS", (0, 0x80000000), (1, 0x7FFFFFFF)),
                           ("SCAN_INTERVAL", (3, 2049), (4, 2048)),
                           ("MODE", (0x0C, 0x00, 0x1C), (0x3B, 0x10))):
        for value in bad:
            b.write(reg, value)
        for value in good:
            b.write(reg, value)
            b.read(reg)
    for name in ("WSALT_LO", "WSALT_HI", "OP_KEY_LO", "OP_KEY_HI", "OP_ARG", "OP_BITMAP0", "OP_BITMAP1",
                 "OP_BITMAP2", "OP_BITMAP3"):
        b.write(name, 0xA5000000 | REG[name])
        b.read(name)
    b.read("CTRL")
    # commit twice, second refused while pending
    b.write("MODE", 0x25)
    b.write("CTRL", 1)
    b.write("CTRL", 1)
    b.reads(["STATUS", "ACTIVE_MODE"])
    # op codes 0 and 7, then busy during initialization
    b.write("OP_CMD", 0)
    b.write("OP_CMD", 7)
    b.write("OP_KEY_LO", 0)
    b.write("OP_KEY_HI", 0)
    b.write("OP_CMD", OP_BL_READ)
    b.reads(["OP_STATUS", "STATUS", "OP_CMD"])
    b.write("OP_CMD", OP_BL_READ)
    b.write("CTRL", 2)
    b.reads(["STATUS"])
    b.write("BSALT_LO", 0x11111111)
    b.reads(["BSALT_LO", "BSALT_GEN"])
    after = b.done + 30
    b.reads(["STATUS", "OP_STATUS", "ACTIVE_MODE", "ACTIVE_WINDOW_MS", "ACTIVE_THRESHOLD",
             "ACTIVE_BLOCK_MS", "ACTIVE_SCAN_INTERVAL"], after)
    # a salt write is refused while an entry is valid
    b.write("OP_KEY_LO", 0x01020304, after)
    b.write("OP_KEY_HI", 0x00010000, after)
    b.write("OP_CMD", OP_BL_INSERT, after)
    b.write("BSALT_HI", 0x22222222, after + 40)
    b.reads(["BSALT_HI", "BSALT_GEN", "BL_OCCUPANCY", "OP_STATUS"], after + 44)
    b.write("STICKY", 7, after + 60)
    b.reads(["STICKY"], after + 64)


def random_mixed(b, cycles=6000, sources=60, ops=True, reset=False):
    b.note("random traffic, modes, commits, software ops and backpressure on both streams")
    formal = b.profile == "formal"
    inc = b.rng.choice([3, 10_000, 50_000])
    b.time(0, TIME_BASE_NS + b.rng.getrandbits(40), inc)
    b.ready(0, 1, 1)
    threshold = b.rng.randint(3, 8) if formal else b.rng.randint(6, 24)
    b.configure(threshold=threshold, window_ms=b.rng.choice([1, 2, 5, 1000]),
                block_ms=b.rng.choice([2, 10, 100]), scan_interval=b.rng.choice([4, 8, 64]))
    pool = [b.source(ipv4=b.rng.random() < 0.7) for _ in range(sources)]
    dsts = {id(src): [b.random_addr(src.ipv4) for _ in range(b.rng.choice([2, 4, 40]))] for src in pool}
    start = b.done + 5
    cycle = start
    end = start + cycles
    while cycle < end:
        burst = b.rng.randint(1, 60)
        for _ in range(burst):
            src = b.rng.choice(pool)
            b.header(cycle, src.desc(b.rng.choice(dsts[id(src)]), b.rng.choice([80, 443, 53, 22]),
                                     b.rng.choice([6, 17, 1, 132])))
            cycle += 1
        cycle += b.rng.choice([0, 0, 1, 2, 5, 20])
    for cycle in range(start, end, 97):
        if b.rng.random() < 0.3:
            b.ready(cycle, verdict=0)
            b.ready(cycle + b.rng.randint(1, 30), verdict=1)
        if b.rng.random() < 0.3:
            b.ready(cycle + 11, event=0)
            b.ready(cycle + 11 + b.rng.randint(1, 80), event=1)
    cycle = start
    while cycle < end:
        choice = b.rng.random()
        if choice < 0.15:
            b.configure(at=cycle, mode=mode_word(b.rng.randint(0, 1), b.rng.randint(0, 1),
                                                 b.rng.randint(0, 2), b.rng.randint(1, 3)))
        elif choice < 0.25:
            b.configure(at=cycle, threshold=b.rng.randint(2, 8) if formal else b.rng.randint(4, 30))
        elif choice < 0.3:
            b.write("WSALT_LO", b.rng.getrandbits(32), cycle)
            b.write("WSALT_HI", b.rng.getrandbits(32), cycle)
            b.write("CTRL", 2, cycle)
        elif choice < 0.6 and ops:
            src = b.rng.choice(pool)
            op = b.rng.choice([OP_BL_INSERT, OP_BL_DELETE, OP_BL_READ, OP_SK_INSERT, OP_SK_DELETE, OP_SK_READ])
            b.sw(op, src.key(), cycle, arg=b.rng.choice([0, 1, 5]), bitmap=b.rng.getrandbits(b.prof.bm_bits))
            b.sw_results(b.wnext + 30, slot=True)
        else:
            b.reads(b.rng.sample(["STATUS", "STICKY", "CNT_HEADERS", "CNT_PASS", "CNT_INSERT", "CNT_RELEASE",
                                  "BL_OCCUPANCY", "MS_NOW", "EPOCH", "CNT_SCAN_WAIT", "CNT_EVT_LOSS"], 3), cycle)
        cycle = max(b.wnext, b.rnext) + b.rng.randint(10, 200)
    tail = end + 400
    if reset:
        point = start + b.rng.randint(cycles // 3, 2 * cycles // 3)
        accepted = [c for c in b.probe().accepts if c >= point]
        b.check(accepted, "no header accepted after the reset point")
        reset_at = accepted[0] + b.rng.randint(1, b.prof.pipe_last - 1)
        length = b.rng.choice([1, 2, 5, 9])
        b.stim.rst(reset_at, length)
        # descriptors queued behind the reset wait for initialization
        tail += length + b.prof.init_done_cycle

        def check(result):
            in_flight = [c for c in result.accepts if reset_at - b.prof.pipe_last < c < reset_at]
            b.check(in_flight, "no header in flight at the reset")
            b.check(any(c > reset_at for c in result.accepts), "no header after the reset")
        b.checks.append(check)
    b.ready(tail - 200, verdict=1, event=1)
    b.reads(["CNT_HEADERS", "CNT_PASS", "CNT_MARK", "CNT_DROP", "CNT_MIRROR", "CNT_INSERT", "CNT_RELEASE",
             "CNT_OVERFLOW", "CNT_EVT_LOSS", "BL_OCCUPANCY"], tail)


def release_random(b, segments=12, sources=5, event_stalls=True):
    b.note("random release traffic at the formal size: header runs up to the free-cycle premise, a tick "
           "every few cycles, short block durations, scan interval commits and event backpressure")
    b.time(0, TIME_BASE_NS, b.rng.choice([1_000_000, 500_000, 250_000]))
    b.ready(0, 1, 1)
    intervals = [4, 5, 6, 8, 12, 19, 24]
    interval = b.rng.choice(intervals)
    b.configure(threshold=b.rng.randint(2, 4), block_ms=b.rng.randint(1, 10), scan_interval=interval)
    pool = [b.source(ipv4=b.rng.random() < 0.7) for _ in range(sources)]
    dsts = {id(src): [b.random_addr(src.ipv4) for _ in range(8)] for src in pool}
    cycle = b.done + 5
    for _ in range(segments):
        length = b.rng.randint(150, 400)
        end = cycle + length
        if b.rng.random() < 0.7:
            new = b.rng.choice(intervals)
            b.configure(at=cycle, scan_interval=new, block_ms=b.rng.randint(1, 10))
        else:
            new = interval
            b.time(cycle, TIME_BASE_NS + cycle * 1_000_000, b.rng.choice([1_000_000, 500_000, 250_000]))
        # runs stay within the premise of both intervals, since the commit applies a few cycles later
        longest = min(15, min(interval, new) - 4)
        interval = new
        while cycle < end:
            for _ in range(b.rng.randint(0, longest)):
                src = b.rng.choice(pool)
                b.header(cycle, src.desc(b.rng.choice(dsts[id(src)])))
                cycle += 1
            cycle += b.rng.choice([1, 1, 1, 2, 5])
        if event_stalls and b.rng.random() < 0.3:
            stall = b.rng.randint(cycle - length, cycle - 20)
            b.ready(stall, event=0)
            b.ready(stall + b.rng.randint(1, 40), event=1)
        cycle = max(cycle, b.wnext)
    b.reads(["CNT_INSERT", "CNT_RELEASE", "BL_OCCUPANCY", "CNT_EVT_LOSS"], cycle + 300)

def refresh_expired(b, block_ms=8, interval=19, headers=1200):
    b.note("a source refreshes its own entry again and again with entries that are expired on arrival, "
           "while scan ops sampled before each refresh see the new entry live")
    b.time(0, TIME_BASE_NS, 1_000_000)
    b.ready(0, 1, 1)
    b.configure(threshold=1, block_ms=block_ms, scan_interval=interval)
    src = b.source()
    dsts = []
    while len(dsts) < 32:
        dst = b.random_addr(True)
        if b.hasher.bit_index(src.desc(dst), 0, 0)[1]:
            dsts.append(dst)
    # runs of 15 headers and one free cycle, the longest the release premise allows
    cycle = b.done + 20
    for index in range(headers):
        b.header(cycle, src.desc(dsts[index % len(dsts)]))
        cycle += 2 if index % 15 == 14 else 1
    b.reads(["CNT_INSERT", "CNT_RELEASE", "BL_OCCUPANCY"], cycle + 200)

    def check(result):
        kinds = [(value & 0xF, (value >> 4) & 0xF) for value in records(result) if record_key(value) == src.key()]
        chained = sum(1 for index in range(3, len(kinds))
                      if kinds[index - 3:index + 1] == [(REC_RELEASE, CAUSE_REL_REFRESH), (REC_INSERT, 0),
                                                        (REC_RELEASE, CAUSE_REL_REFRESH), (REC_INSERT, 0)])
        b.note(f"{chained} refreshes of an entry that was itself a refresh")
        b.check(chained >= 10, f"only {chained} chained refreshes")
        b.check(insert_release_pairs(result), "insert without exactly one release")
    b.checks.append(check)

def software_entries(b, count, arg, cycle):
    """Blacklist inserts by software of count IPv4 keys, 13 cycles apart from cycle on."""
    keys = [(0x0001 << 48) | b.rng.getrandbits(32) for _ in range(count)]
    b.write("OP_KEY_HI", keys[0] >> 32, cycle)
    b.write("OP_ARG", arg, cycle)
    cycle = b.wnext + 2
    for key in keys:
        b.write("OP_KEY_LO", key & MASK32, cycle)
        b.write("OP_CMD", OP_BL_INSERT, cycle + 2)
        cycle += 13
    return keys, cycle


def interval_lookup(result, settings):
    """Largest scan interval in force over a span of cycles, from the commits in their order."""
    applied = result.trace["commit"]

    def lookup(first, last):
        largest = 0
        value = 64
        for index, cycle in enumerate(applied):
            if cycle >= last:
                break
            if cycle >= first:
                largest = max(largest, value)
            value = settings[index]
        return max(largest, value)
    return lookup


def release_commit(b, sets_per_group=32):
    b.note("scan interval commits from 4 to 16 and back to 4 while entries wait for release")
    b.time(0, TIME_BASE_NS, 100_000)
    b.ready(0, 1, 1)
    b.configure(scan_interval=4)
    first, cycle = software_entries(b, sets_per_group, 2, b.done + 10)
    widen = b.configure(at=cycle + 1500, scan_interval=16)
    second, cycle = software_entries(b, sets_per_group, 2, widen + 50)
    narrow = b.configure(at=cycle + 8000, scan_interval=4)
    b.reads(["CNT_RELEASE", "BL_OCCUPANCY", "CNT_EVT_LOSS"], narrow + 4 * b.prof.bl_sets + 600)

    def check(result):
        b.check(len(result.trace["commit"]) == 3, "commit count")
        b.check(len(records(result, REC_RELEASE)) == len(first) + len(second), "release count")
        b.check(insert_release_pairs(result), "insert without exactly one release")
        delays = check_release_bound(b, result, interval_lookup(result, [4, 16, 4]))
        stretched = [delay for expired, delay in delays if expired < widen and delay > 4 * b.prof.bl_sets + 23]
        b.check(stretched, "no entry waited across the widening commit beyond the old interval's bound")
    b.checks.append(check)


def release_busy(b, interval=20, entries=32):
    b.note("entries expire under runs of 15 headers with one free cycle between them, the longest the "
           "release premise allows")
    b.time(0, TIME_BASE_NS, 100_000)
    b.ready(0, 1, 1)
    b.configure(scan_interval=interval)
    keys, cycle = software_entries(b, entries, 60, b.done + 10)
    start = b.wnext + 20
    end = start + b.prof.bl_sets * interval + 2000
    index = 0
    for cycle in range(start, end):
        if (cycle - start) % 16 != 15:
            b.header(cycle, make_desc(0x0A000000 | index & 0xFFFFFF, 0xC0A80001, True))
            index += 1
    b.reads(["CNT_RELEASE", "BL_OCCUPANCY", "CNT_SCAN_WAIT"], end + 400)

    def check(result):
        b.check(len(records(result, REC_RELEASE)) == len(keys), "release count")
        b.check(all(start <= expired for expired, _ in release_delays(result)), "entry expired before the traffic")
        check_release_bound(b, result, lambda first, last: interval)
    b.checks.append(check)


EDGE_REGISTERS = (
    "CNT_HEADERS", "CNT_PASS", "CNT_MARK", "CNT_DROP", "CNT_MIRROR", "CNT_INSERT", "CNT_RELEASE", "CNT_OVERFLOW",
    "CNT_EVT_LOSS", "CNT_SCAN_WAIT", "CNT_TIME_STEP", "BL_OCCUPANCY", "STATUS", "STICKY", "OP_STATUS",
    "OP_RES_EXPIRY", "MS_NOW", "EPOCH", "ACTIVE_MODE", "ACTIVE_THRESHOLD", "BSALT_GEN",
)


def counter_reads(b, cycles=4000, sources=20, threshold=3, fill=True, optional=("BSALT_GEN",), admitted_share=0):
    b.note("back-to-back register reads in the cycles around counter and status changes under traffic")
    b.watch = EDGE_REGISTERS
    inc = 40_000
    b.ready(0, 1, 1)
    b.configure(threshold=threshold, window_ms=20, block_ms=2, scan_interval=4)
    start = b.done + 80
    end = start + cycles

    # time bus stepping forward and back
    b.time(0, TIME_BASE_NS, inc)
    offset = 0
    for fraction, jump in ((0.3, 7_000_000), (0.7, -3_000_000)):
        step = start + int(cycles * fraction)
        offset += jump
        b.time(step, TIME_BASE_NS + step * inc + offset, inc)

    # software fills one blacklist set for good, so that its other keys overflow
    first = b.source()
    crowd = [first] + [b.partner(first, sketch=False) for _ in range(9)]
    for index, src in enumerate(crowd[:4] if fill else ()):
        b.sw(OP_BL_INSERT, src.key(), b.done + 16 * index, arg=0x7FFFFFFF)

    # traffic in bursts, where admitted_share of the headers go to an admitted destination of the source
    pool = [b.source(ipv4=b.rng.random() < 0.7) for _ in range(sources)] + crowd[4:]
    admitted = {id(src): src.admitted_addr() for src in pool} if admitted_share else {}
    cycle = start
    while cycle < end:
        for _ in range(b.rng.randint(1, 40)):
            src = b.rng.choice(pool)
            if admitted_share and b.rng.random() < admitted_share:
                dst = admitted[id(src)]
            else:
                dst = b.random_addr(src.ipv4)
            b.header(cycle, src.desc(dst))
            cycle += 1
        cycle += b.rng.choice([0, 1, 2, 3, 6])

    # collector stalls long enough to lose records
    for fraction in (0.2, 0.6):
        stall = start + int(cycles * fraction)
        b.ready(stall, event=0)
        b.ready(stall + 700, event=1)

    # commits, software ops, salts and sticky clears
    actions = (2, 3, 1)
    commits = 0
    cycle = start
    while cycle < end:
        choice = b.rng.random()
        if choice < 0.3:
            b.configure(at=cycle, mode=mode_word(action=actions[commits % 3]), threshold=b.rng.randint(3, 5))
            commits += 1
        elif choice < 0.6:
            op = b.rng.choice([OP_BL_INSERT, OP_BL_INSERT, OP_BL_DELETE, OP_BL_READ, OP_SK_READ])
            src = b.rng.choice(crowd[4:] if b.rng.random() < 0.5 else pool)
            b.sw(op, src.key(), cycle, arg=b.rng.choice([0, 1, 3]))
        elif choice < 0.75:
            b.write("WSALT_LO", b.rng.getrandbits(32), cycle)
            b.write("CTRL", 2, cycle)
        elif choice < 0.9:
            b.write("STICKY", 7, cycle)
        else:
            b.write("BSALT_LO", b.rng.getrandbits(32), cycle)
        cycle = b.wnext + b.rng.randint(20, 120)

    # Reads never change state, so the changes of a probe run without reads are the final ones.
    # Rare registers first get one read in the cycle before a change and one in the cycle of another.
    changes = {name: sorted(c for c in seen if start <= c <= end)
               for name, seen in b.probe().trace["visible"].items()}
    reserved = {}
    for name in sorted(EDGE_REGISTERS, key=lambda name: len(changes.get(name, ()))):
        for side in (0, 1):
            for visible in changes.get(name, ()):
                at = visible - 1 + side
                if all(abs(at - other) >= 2 for other in reserved):
                    reserved[at] = name
                    break
    targets = sorted(reserved)

    # every other slot goes to the register that changes right at it or right after it and has the
    # fewest reads on that side of a change so far
    edges = {name: set(seen) for name, seen in changes.items()}
    aimed = {(name, side): 0 for name in EDGE_REGISTERS for side in (0, 1)}
    cycle = start - 20
    while cycle < end + 40 or targets:
        if targets and targets[0] < cycle + 2:
            at = targets.pop(0)
            b.check(b.read(reserved[at], at) == at, f"read of {reserved[at]} moved off cycle {at}")
        else:
            near = [(name, side) for name in EDGE_REGISTERS for side in (0, 1)
                    if cycle + 1 - side in edges.get(name, ())]
            if near:
                name, side = min(near, key=lambda entry: (aimed[entry], b.rng.random()))
                aimed[(name, side)] += 1
            else:
                name = b.rng.choice(EDGE_REGISTERS)
            b.read(name, cycle)
        cycle = b.rnext + (1 if b.rng.random() < 0.2 else 0)

    def check(result):
        taken = {}
        for entry in result.axi:
            if entry[0] == "R":
                taken.setdefault(REG_NAME[entry[4]], set()).add(entry[1] - 1)
        for name in EDGE_REGISTERS:
            seen = [c for c in result.trace["visible"].get(name, ()) if start <= c <= end]
            before = sum(1 for c in seen if c - 1 in taken.get(name, ()))
            after = sum(1 for c in seen if c in taken.get(name, ()))
            if name not in optional:
                b.check(before and after, f"{name}: {len(seen)} changes, {before} read one cycle before, "
                        f"{after} in the first cycle")
    b.checks.append(check)


def latency_trace(b, headers=200_000, sources=3000):
    b.note("200,000 headers at one per clock with verdict ready high, no stall and latency 11")
    b.time(0, TIME_BASE_NS, 3)
    b.ready(0, 1, 1)
    b.configure(threshold=40, mode=mode_word(v4_prefix24=0, v6_fold128=1, field=2, action=2))
    pool = [b.source(ipv4=b.rng.random() < 0.6) for _ in range(sources)]
    start = b.done
    for offset in range(headers):
        src = pool[min(int(b.rng.expovariate(1 / 400)), sources - 1)]
        b.header(start + offset, src.desc(b.random_addr(src.ipv4) if b.rng.random() < 0.3 else 0x0A000001,
                                          b.rng.choice([80, 443, 53, 8080]), b.rng.choice([6, 17, 1])))

    def check(result):
        b.check(result.accepts == list(range(start, start + headers)), "input stalled")
        b.check(all(v - a == 11 for a, (v, _) in zip(result.accepts, result.verdicts)), "latency not 11")
    b.checks.append(check)


def accuracy_trace(b, seed=1, stress=False, late=False):
    import accuracy
    trace = accuracy.build_trace(seed)
    if stress:
        accuracy.add_stress(trace)
    if late:
        accuracy.add_late(trace)
    accuracy.add_to_builder(b, trace)

    # the testbench matches every verdict to the model's, so these figures are the RTL's too
    def check(result):
        b.check(result.accepts == list(range(b.accuracy_start, b.accuracy_start + len(trace.headers))),
                "input stalled")
        figures = accuracy.score(trace, result, b.accuracy_start)
        b.check(figures["scanners_blocked"] >= accuracy.TARGET_SCANNERS_BLOCKED,
                f"scanners blocked {figures['scanners_blocked']:.4f}")
        b.check(figures["benign_blocked"] <= accuracy.TARGET_BENIGN_BLOCKED,
                f"benign sources blocked {figures['benign_blocked']:.5f}")
    b.checks.append(check)


def ms_before(result, cycle):
    """Millisecond clock seen by an item accepted in cycle (no reset in between)."""
    return sum(1 for tick in result.trace["tick"] if tick < cycle)


def read_value(result, cycle):
    for entry in result.axi:
        if entry[0] == "R" and entry[1] == cycle + 1:
            return entry[3]
    raise ScenarioError(f"no read taken in cycle {cycle}")


def record_fields(value):
    return {"kind": value & 0xF, "cause": (value >> 4) & 0xF, "way": (value >> 8) & 3,
            "set": (value >> 16) & 0xFFFF, "key": record_key(value), "expiry": value >> 96}


def sequential_sweep(b, port_threshold=120):
    b.note("an in-order address sweep and an in-order port sweep, each blocked")
    b.time(0, TIME_BASE_NS, 50_000)
    b.ready(0, 1, 1)
    b.configure(threshold=b.prof.bm_bits)

    # address sweep, all 128 bits needed
    sweep = [0x0A000000 + index for index in range(128)]
    first = b.find(lambda s: s.admitted(sweep[0]))
    bits = [first.bit(dst) for dst in sweep]
    b.check(len(set(bits)) == 128, f"address sweep sets {len(set(bits))} distinct bits")
    start = b.done + 10
    for index, dst in enumerate(sweep):
        b.header(start + index, first.desc(dst))
    crossing = start + 127
    for index in range(6):
        b.header(crossing + 1 + index, first.desc(sweep[index]))

    # port sweep under a new salt after a field commit
    salt = b.rng.getrandbits(64)
    stage = crossing + 20
    b.write("WSALT_LO", salt & MASK32, stage)
    b.write("WSALT_HI", salt >> 32, stage)
    b.write("CTRL", 2, stage)
    commit = b.configure(at=stage, mode=mode_word(field=1), threshold=port_threshold)
    probe = b.probe(commit + 200)
    applied = [cycle for cycle in probe.trace["commit"] if cycle > commit]
    b.check(applied, "field commit not applied")
    flip = applied[0]
    b.check(flip in probe.trace["wsalt_flip"] and flip in probe.trace["window_end"],
            "salt flip and window end not at the field commit")
    server = b.random_addr(True)
    second = b.find(lambda s: s.sketch_set(salt) != first.sketch_set(salt) and s.admitted(server, salt, 1, 1))
    port_bits = [second.bit(server, salt, 1, port) for port in range(1, 129)]
    b.check(len(set(port_bits[:127])) == 127, "ports 1 to 127 do not set 127 distinct bits")
    seen = set()
    port_crossing_index = None
    for index, bit in enumerate(port_bits):
        seen.add(bit)
        if len(seen) == port_threshold:
            port_crossing_index = index
            break
    b.check(port_crossing_index is not None, "port sweep never reaches the threshold")
    port_start = flip + 5
    for index in range(128):
        b.header(port_start + index, second.desc(server, dst_port=index + 1))
    port_crossing = port_start + port_crossing_index
    b.reads(["ACTIVE_MODE", "ACTIVE_THRESHOLD", "CNT_INSERT", "BL_OCCUPANCY"], port_start + 200)

    def check(result):
        for index in range(127):
            b.check(reason_of(verdict_at(result, start + index)) == RSN_COUNTED, f"address header {index} not counted")
        b.check(reason_of(verdict_at(result, crossing)) == RSN_CROSSING, "address sweep not blocked at bit 128")
        for index in range(6):
            b.check(reason_of(verdict_at(result, crossing + 1 + index)) == RSN_LISTED, "address scanner not listed")
        b.check(flip in result.trace["commit"], "field commit moved")
        for index in range(port_crossing_index):
            b.check(reason_of(verdict_at(result, port_start + index)) == RSN_COUNTED, f"port {index + 1} not counted")
        b.check(reason_of(verdict_at(result, port_crossing)) == RSN_CROSSING, "port sweep not blocked")
        for cycle in range(port_crossing + 1, port_start + 128):
            b.check(reason_of(verdict_at(result, cycle)) == RSN_LISTED, "port scanner not listed")
        keys = [record_key(v) for v in records(result, REC_INSERT)]
        b.check(keys == [first.key(), second.key()], "insert records")
    b.checks.append(check)


def reported_retry(b, threshold=6, short_ms=4):
    b.note("a refused crossing retries quietly from its reported slot and succeeds when a way expires")
    b.time(0, TIME_BASE_NS, 50_000)
    b.ready(0, 1, 1)
    b.configure(threshold=threshold, block_ms=1000, mode=mode_word(action=2))
    # a set the scanner will not reach during the test
    scanner = b.find(lambda s: s.bl_set() >= b.prof.bl_sets // 2)
    target = scanner.bl_set()
    fillers = [b.find(lambda s: s.bl_set() == target) for _ in range(4)]
    b.check(len({src.key() for src in fillers + [scanner]}) == 5, "keys not distinct")
    cycle = b.done
    for src in fillers[:3]:
        cycle = b.sw(OP_BL_INSERT, src.key(), cycle, arg=0) + 16
    cycle = b.sw(OP_BL_INSERT, fillers[3].key(), cycle, arg=short_ms) + 16
    b.sw_results(cycle)
    b.read("BL_OCCUPANCY", cycle + 4)
    start = cycle + 10
    dsts = scanner.distinct_dsts(threshold + 60)
    for index in range(threshold):
        b.header(start + index, scanner.desc(dsts[index]))
    crossing = start + threshold - 1

    probe = b.probe(crossing + 40)
    short = [record_fields(v) for v in records(probe, REC_INSERT) if record_key(v) == fillers[3].key()]
    b.check(len(short) == 1, "short entry not inserted")
    expiry = short[0]["expiry"]
    short_way = short[0]["way"]
    b.check(expiry > ms_before(probe, crossing), "short entry expired before the crossing")
    expiry_tick = probe.trace["tick"][expiry - 1]

    # quiet retries up to the expiry tick
    retries = list(range(crossing + 1, expiry_tick - 3, 2)) + list(range(expiry_tick - 3, expiry_tick + 5))
    for index, at in enumerate(retries):
        b.header(at, scanner.desc(dsts[threshold + index % 60]))
    success = expiry_tick + 1
    b.reads(["CNT_OVERFLOW", "CNT_INSERT", "CNT_RELEASE", "BL_OCCUPANCY"], expiry_tick + 40)

    def check(result):
        b.check(result.trace["tick"][expiry - 1] == expiry_tick, "expiry tick moved")
        b.check(reason_of(verdict_at(result, crossing)) == RSN_REFUSED, "crossing into the full set not refused")
        b.check(verdict_at(result, crossing) & 3 == 2, "refused crossing without the block action")
        for at in retries:
            reason = reason_of(verdict_at(result, at))
            if at < success:
                b.check(reason == RSN_REPORTED, f"retry in cycle {at} not quietly refused")
            elif at == success:
                b.check(reason == RSN_CROSSING, "first retry after expiry failed")
            else:
                b.check(reason == RSN_LISTED, f"header in cycle {at} not listed")
        fields = [record_fields(v) for v in records(result)]
        b.check([(f["kind"], f["cause"]) for f in fields[4:]] == [
            (REC_OVERFLOW, 0), (REC_RELEASE, 2), (REC_INSERT, 2)], "record sequence after the crossing")
        overflow, release, insert = fields[4:]
        b.check(overflow["key"] == scanner.key() and overflow["set"] == target, "overflow record")
        b.check(release["key"] == fillers[3].key() and release["way"] == short_way, "release of the expired way")
        b.check(insert["key"] == scanner.key() and insert["way"] == short_way, "retried insert way")
        b.check(insert["expiry"] == expiry + 1000, "retried insert expiry")
    b.checks.append(check)


def maint_room(b, sets=128, threshold=4, scanners=10):
    b.note("scan releases at interval 4 with a collector at half rate, crossings right after scan ops lose nothing")

    def fill(builder, keys):
        builder.time(0, TIME_BASE_NS, 3)
        builder.ready(0, 1, 1)
        builder.configure(threshold=threshold, block_ms=2, scan_interval=2048)
        builder.write("OP_KEY_HI", 0x00010000, builder.done)
        cycle = builder.done + 4
        for key in keys:
            builder.write("OP_KEY_LO", key & MASK32, cycle)
            builder.write("OP_CMD", OP_BL_INSERT, cycle + 2)
            cycle += 13
        return cycle

    count = sets * b.prof.bl_ways
    scratch = Builder(b.name, b.profile, b.hasher)
    switch = fill(scratch, [0x00010000_00000000 | index for index in range(count)]) + 20
    probe = scratch.probe(switch)
    scans = [entry for entry in probe.trace["scan"] if entry[2] is not None]
    first_set = (scans[-1][2] + 1) % b.prof.bl_sets if scans else 0

    # four keys per set ahead of the blacklist pointer
    wanted = [(first_set + index) % b.prof.bl_sets for index in range(sets)]
    per_set = {index: [] for index in wanted}
    filled = 0
    while filled < count:
        key = (0x0001 << 48) | b.rng.getrandbits(32)
        index = b.hasher.blacklist_index(key, 0)
        if index in per_set and len(per_set[index]) < b.prof.bl_ways and key not in per_set[index]:
            per_set[index].append(key)
            filled += 1
    keys = [key for index in wanted for key in per_set[index]]
    b.check(fill(b, keys) + 20 == switch, "fill timing changed")
    b.read("BL_OCCUPANCY", switch - 10)

    # scanners one header short of crossing
    sources = [b.find(lambda s: s.bl_set() not in per_set) for _ in range(scanners)]
    dsts = {id(src): src.distinct_dsts(threshold) for src in sources}
    cycle = switch - 10 - scanners * (threshold - 1)
    for src in sources:
        for index in range(threshold - 1):
            b.header(cycle, src.desc(dsts[id(src)][index]))
            cycle += 1
    b.configure(at=switch, scan_interval=4)
    b.time(switch, TIME_BASE_NS + 3 * switch, 100_000)
    heavy_end = switch + 1600
    for at in range(switch, heavy_end):
        b.ready(at, event=(at - switch) % 2)

    crossings = []
    after = switch + 100
    limit = b.prof.efifo_maint_limit
    for src in sources:
        probe = b.probe(heavy_end)
        candidates = [entry for entry in probe.trace["scan"]
                      if entry[0] >= after and entry[2] is not None and entry[3] + 4 >= limit - 1]
        b.check(candidates, "no scan op at the room limit left for a crossing")
        exact = [entry for entry in candidates if entry[3] + 4 == limit]
        at = (exact or candidates)[0][0] + 1
        b.header(at, src.desc(dsts[id(src)][threshold - 1]))
        crossings.append(at)
        after = at + 40
    middle = b.reads(["CNT_EVT_LOSS", "STICKY"], crossings[len(crossings) // 2] + 20) - 2
    b.ready(heavy_end, event=1)
    final = b.read("CNT_EVT_LOSS", heavy_end + 4 * b.prof.bl_sets + 400)
    b.reads(["STICKY", "CNT_RELEASE", "BL_OCCUPANCY"])

    def check(result):
        scan_at = {entry[0]: entry for entry in result.trace["scan"]}
        for src, at in zip(sources, crossings):
            entry = scan_at.get(at - 1)
            b.check(entry is not None and entry[2] is not None and entry[3] + 4 >= limit - 1,
                    f"crossing in cycle {at} not right after a scan op at the room limit")
            b.check(reason_of(verdict_at(result, at)) == RSN_CROSSING, f"no crossing in cycle {at}")
            inserts = [v for v in records(result, REC_INSERT) if record_key(v) == src.key()]
            b.check(len(inserts) == 1, f"insert record of the crossing in cycle {at} missing")
        limited = [entry for entry in result.trace["scan"] if switch <= entry[0] < heavy_end and entry[2] is None]
        b.check(limited, "the room rule never held back a blacklist visit")
        releases = [v for v in records(result, REC_RELEASE) if (v >> 4) & 0xF == 0]
        b.check(len(releases) >= count, "filled entries not all released")
        for at in (middle, middle + 2, final, final + 2):
            b.check(read_value(result, at) == 0, f"loss count or sticky flag not zero in the read in cycle {at}")
    b.checks.append(check)


def collector_stall_sweep(b, threshold=3, windows=300):
    b.note("the collector never takes a record, the sketch sweep goes on and a late scanner still crosses")
    inc = 50_000
    b.time(0, TIME_BASE_NS, inc)
    b.ready(0, 1, 0)
    b.configure(threshold=threshold, window_ms=1, scan_interval=4, block_ms=1)
    probe = b.probe(b.done + (windows + 20) * 20)
    ends = probe.trace["window_end"]
    b.check(len(ends) > windows, "too few window ends")

    # two sources cross in every early window and list for 1 ms, so their inserts, and the releases of the
    # expired ways they take, fill the event FIFO; refused sources would stay reported and record nothing more
    churn_windows = range(2, 42)
    churn = []
    crossings = []
    for window_index in churn_windows:
        window = ends[window_index]
        for offset in range(2):
            src = b.source()
            churn.append(src)
            for index, dst in enumerate(src.distinct_dsts(threshold)):
                b.header(window + 2 + 2 * index + offset, src.desc(dst))
            crossings.append(window + 2 + 2 * (threshold - 1) + offset)
    b.configure(at=ends[churn_windows[-1] + 1] + 2, block_ms=60000)

    listed = []
    while len(listed) < b.prof.bl_ways:
        src = b.source()
        if src.key() not in [s.key() for s in listed]:
            listed.append(src)
    late = b.source()
    late_set = late.sketch_set()

    # fill the blacklist set for good
    for index, src in enumerate(listed):
        window = ends[churn_windows[-1] + 4 + index]
        for offset, dst in enumerate(src.distinct_dsts(threshold)):
            b.header(window + 2 + offset, src.desc(dst))
    keys = {src.key() for src in listed + churn + [late]}
    b.check(len(keys) == len(listed) + len(churn) + 1, "keys not distinct")
    late_window = 188
    late_dsts = late.distinct_dsts(threshold + 3)
    window = ends[late_window]
    for index, dst in enumerate(late_dsts):
        b.header(window + 10 + index, late.desc(dst))
    late_crossing = window + 10 + threshold - 1
    tail = ends[windows] + 40
    b.reads(["STICKY", "CNT_EVT_LOSS", "CNT_OVERFLOW", "CNT_INSERT"], tail)
    b.ready(tail + 20, event=1)
    b.reads(["STICKY", "CNT_EVT_LOSS"], tail + 200)

    def check(result):
        b.check(result.trace["window_end"][:windows] == ends[:windows], "window ends moved")
        for at in crossings:
            b.check(reason_of(verdict_at(result, at)) == RSN_CROSSING, f"early source in cycle {at} not listed")
        full_scans = [entry[0] for entry in result.trace["scan"] if entry[2] is not None]
        last_full = max(cycle for cycle in full_scans if cycle < late_crossing)
        passed = sum(1 for cycle in ends if last_full < cycle < late_crossing)
        b.check(passed > 128, f"only {passed} windows without a blacklist visit before the late scanner")
        sketch_only = [entry for entry in result.trace["scan"] if last_full < entry[0] < late_crossing]
        b.check({entry[1] for entry in sketch_only} == set(range(b.prof.sk_sets)), "sketch sweep stopped")
        for index in range(threshold - 1):
            b.check(reason_of(verdict_at(result, late_crossing - threshold + 1 + index)) == RSN_COUNTED,
                    "late scanner not counted")
        verdict = verdict_at(result, late_crossing)
        b.check(reason_of(verdict) == RSN_REFUSED and verdict & 3 == 1, "late scanner did not cross")
        for index in range(1, 4):
            verdict = verdict_at(result, late_crossing + index)
            b.check(reason_of(verdict) == RSN_REPORTED and verdict & 3 == 1, "late scanner not blocked after crossing")
        b.check(read_value(result, tail) & 2 == 0, "overdue flag set")
        b.check(read_value(result, tail + 2) > 0, "no record lost")
        late_records = [v for v in records(result) if record_key(v) == late.key()]
        b.check(not late_records, "late scanner's overflow record delivered")
    b.checks.append(check)


def expiry_edge(b, threshold=6, block_ms=3):
    b.note("a header in the expiry millisecond is not listed, one a millisecond earlier is, across a tick")
    b.time(0, TIME_BASE_NS, 50_000)
    b.ready(0, 1, 1)
    b.configure(threshold=threshold, block_ms=block_ms, mode=mode_word(action=2))
    src = b.source()
    dsts = src.distinct_dsts(threshold + 14, admitted=(0, threshold + 11))
    start = b.done + 10
    for index in range(threshold):
        b.header(start + index, src.desc(dsts[index]))
    crossing = start + threshold - 1
    probe = b.probe(crossing + 200)
    expiry = ms_before(probe, crossing) + block_ms
    expiry_tick = probe.trace["tick"][expiry - 1]

    # every header before expiry brings a new bit, so a wrong sketch write shows in the read
    before = list(range(expiry_tick - 10, expiry_tick + 1))
    for index, at in enumerate(before):
        b.header(at, src.desc(dsts[threshold + index]))
    after_dsts = dsts[threshold + 11:threshold + 14]
    after = list(range(expiry_tick + 1, expiry_tick + 6))
    pattern = [0, 1, 0, 2, 1]
    for at, index in zip(after, pattern):
        b.header(at, src.desc(after_dsts[index]))
    read_at = b.sw(OP_SK_READ, src.key(), at=expiry_tick + 20)
    slot_read = b.sw_results(read_at + 20, slot=True) - 8
    b.reads(["CNT_DROP", "CNT_PASS", "BL_OCCUPANCY"], read_at + 40)

    def check(result):
        b.check(result.trace["tick"][expiry - 1] == expiry_tick, "expiry tick moved")
        b.check(reason_of(verdict_at(result, crossing)) == RSN_CROSSING, "no crossing")
        straddle = [at for at in before if at + 4 <= expiry_tick < at + 8]
        b.check(len(straddle) == 4, "no header with the tick between S4 and S8")
        for at in before:
            b.check(ms_before(result, at) == expiry - 1, "header not in the millisecond before expiry")
            b.check(reason_of(verdict_at(result, at)) == RSN_LISTED, f"header in cycle {at} not listed")
        for at in after:
            b.check(ms_before(result, at) == expiry, "header not in the expiry millisecond")
            b.check(reason_of(verdict_at(result, at)) == RSN_COUNTED, f"header in cycle {at} listed after expiry")
        bits = sum(1 << src.bit(dst) for dst in after_dsts)
        b.check(read_value(result, slot_read) & 0xFF == 3, "sketch read count")
        bitmap = sum(read_value(result, slot_read + 2 + 2 * index) << (32 * index) for index in range(4))
        b.check(bitmap == bits, "sketch read bitmap")
    b.checks.append(check)


def rapid_field_commits(b, rounds=60, step_ms=50):
    b.note("counted-field commits back to back, each waiting for a tick, epoch read throughout")
    inc = 50_000
    b.time(0, TIME_BASE_NS, inc)
    b.ready(0, 1, 1)
    src = b.source()
    start = b.done + 10
    for offset in range(0, rounds * 4 + 60, 3):
        b.header(start + offset, src.desc(b.random_addr(True), b.rng.randrange(1, 1024), b.rng.choice([6, 17, 1])))
    cycle = start
    fields = (1, 2, 0)
    for index in range(rounds):
        b.write("MODE", mode_word(field=fields[index % 3]), cycle)
        cycle = b.write("CTRL", 1, cycle) + 2
    for index in range(rounds * 2 + 20):
        b.read("EPOCH" if index % 2 == 0 else "MS_NOW", start)

    # a forward step of the bus with 1 ms windows
    commit = b.configure(at=cycle + 40, window_ms=1)
    step = commit + 80
    b.reads(["EPOCH", "MS_NOW"], step - 4)
    b.time(step, TIME_BASE_NS + step * inc + step_ms * 1_000_000, inc)
    b.reads(["EPOCH", "MS_NOW", "CNT_TIME_STEP", "EPOCH", "MS_NOW"], step)
    b.reads(["EPOCH", "MS_NOW", "ACTIVE_MODE", "ACTIVE_WINDOW_MS"], step + 60)

    def check(result):
        ticks = set(result.trace["tick"])
        ends = result.trace["window_end"]
        b.check(all(cycle in ticks for cycle in ends), "epoch advanced off a tick")
        b.check(len(ends) == len(set(ends)), "epoch advanced twice in a cycle")
        mode_commits = [c for c in result.trace["commit"] if start <= c < step - 80]
        field_ends = [c for c in ends if start <= c < step - 80]
        b.check(len(field_ends) >= 10, f"only {len(field_ends)} field commits started a window")
        b.check(set(field_ends) <= set(mode_commits), "window end without a commit")
        refused = sum(1 for entry in result.axi if entry[0] == "B" and entry[2] == 2)
        b.check(refused >= rounds // 2, "commits not refused while pending")
        b.check(step in result.trace["step"], "bus step missed")
        b.check(step not in ends and step not in ticks, "bus step ticked")
        b.check(sum(1 for c in ends if step <= c < step + 20) <= 1, "epoch jumped at the step")
    b.checks.append(check)


def mode_change_mid_scan(b, old_threshold=20, new_threshold=8):
    b.note("a key mode commit from /32 to /24 while a scanner is mid-window, in-flight headers keep the old bank")
    b.time(0, TIME_BASE_NS, 50_000)
    b.ready(0, 1, 1)
    b.configure(threshold=old_threshold, mode=mode_word(action=1))
    commit = b.configure(at=b.done + 30, threshold=new_threshold, mode=mode_word(v4_prefix24=1, action=2))
    probe = b.probe(commit + 200)
    applied = [cycle for cycle in probe.trace["commit"] if cycle > commit]
    b.check(applied, "mode commit not applied")
    flip = applied[0]
    b.check(flip in probe.trace["window_end"], "mode commit did not start a window")

    scanner = b.source()
    sibling = Source(b, scanner.addr ^ (b.rng.randrange(1, 256)), True, b.rng.getrandbits(136))
    b.check(sibling.key(v4_prefix24=1) == scanner.key(v4_prefix24=1), "sibling outside the /24")
    dsts = scanner.distinct_dsts(16) + scanner.distinct_dsts(new_threshold + 4, v4_prefix24=1)
    old = list(range(flip - 15, flip + 1))
    for index, at in enumerate(old):
        b.header(at, scanner.desc(dsts[index]))
    new = list(range(flip + 1, flip + new_threshold + 5))
    for index, at in enumerate(new):
        src = scanner if index % 2 == 0 else sibling
        b.header(at, src.desc(dsts[16 + index]))
    b.reads(["ACTIVE_MODE", "ACTIVE_THRESHOLD", "EPOCH"], flip - 20)
    b.reads(["ACTIVE_MODE", "ACTIVE_THRESHOLD", "EPOCH", "CNT_INSERT"], flip + 40)

    def check(result):
        b.check(flip in result.trace["commit"], "commit moved")
        for index, at in enumerate(old):
            verdict = verdict_at(result, at)
            b.check(reason_of(verdict) == RSN_COUNTED and verdict & 3 == 0,
                    f"old-bank header {index + 1} not counted under the old threshold")
        in_flight = [at for at in old if at > flip - b.prof.pipe_last]
        b.check(len(in_flight) == b.prof.pipe_last, "too few headers in flight at the commit")
        for index, at in enumerate(new):
            verdict = verdict_at(result, at)
            if index < new_threshold - 1:
                b.check(reason_of(verdict) == RSN_COUNTED, f"new-window header {index + 1} not counted")
            elif index == new_threshold - 1:
                b.check(reason_of(verdict) == RSN_CROSSING and verdict & 3 == 2, "no crossing under the /24 key")
            else:
                b.check(reason_of(verdict) == RSN_LISTED and verdict & 3 == 2, "/24 sibling not listed")
        keys = [record_key(v) for v in records(result, REC_INSERT)]
        b.check(keys == [scanner.key(v4_prefix24=1)], "insert not under the /24 key")
    b.checks.append(check)


def listed_across_commit(b, start, scanner, old, new, actions, at_flip, blocked, free, threshold, block_ms):
    """One key mode change with a live entry of the old key, which must list through the other key."""
    old_action, action = actions
    dsts = scanner.distinct_dsts(threshold, **old)
    if not at_flip:
        for index in range(threshold):
            b.header(start + index, scanner.desc(dsts[index]))
        crossing = start + threshold - 1
        commit = b.configure(at=crossing + 20, mode=mode_word(**new, action=action))
    else:
        commit = b.configure(at=start + threshold, mode=mode_word(**new, action=action))
    probe = b.probe(commit + 100 + 40 * block_ms)
    applied = [cycle for cycle in probe.trace["commit"] if cycle > commit]
    b.check(applied, "key mode commit not applied")
    flip = applied[0]
    b.check(flip in probe.trace["window_end"], "key mode commit did not start a window")

    if at_flip:
        # the crossing header is the last one of the old bank
        crossing = flip
        for index in range(threshold):
            b.header(flip - threshold + 1 + index, scanner.desc(dsts[index]))
    expiry = ms_before(probe, crossing) + block_ms
    expiry_tick = probe.trace["tick"][expiry - 1]
    b.check(expiry_tick - flip >= 40, "entry expires too close to the commit")

    expected = {crossing: (RSN_CROSSING, old_action)}
    if not at_flip:
        for at in (flip - 1, flip):
            b.header(at, scanner.desc(b.random_addr(scanner.ipv4)))
            expected[at] = (RSN_LISTED, old_action)
    # listed group and free siblings
    group = [scanner] + blocked
    timed = []
    cycle = flip + 1
    for _ in range(2):
        for src in group:
            b.header(cycle, src.desc(b.random_addr(src.ipv4)))
            expected[cycle] = (RSN_LISTED, action)
            timed.append(cycle)
            cycle += 1
    for src in free:
        for _ in range(3):
            b.header(cycle, src.desc(src.admitted_addr(**new)))
            expected[cycle] = (RSN_COUNTED, 0)
            cycle += 1
    middle = (cycle + expiry_tick) // 2
    for index, src in enumerate(group):
        b.header(middle + index, src.desc(b.random_addr(src.ipv4)))
        expected[middle + index] = (RSN_LISTED, action)
        timed.append(middle + index)

    # both sides of the expiry tick
    cycle = expiry_tick - len(group) + 1
    for src in group:
        b.header(cycle, src.desc(b.random_addr(src.ipv4)))
        expected[cycle] = (RSN_LISTED, action)
        timed.append(cycle)
        cycle += 1
    for _ in range(2):
        for src in group:
            b.header(cycle, src.desc(src.admitted_addr(**new)))
            expected[cycle] = (RSN_COUNTED, 0)
            timed.append(cycle)
            cycle += 1

    old_key = scanner.key(**old)
    for src in blocked + [scanner]:
        b.check(b.hasher.other_key(src.desc(0), new.get("v4_prefix24", 0), new.get("v6_fold128", 0)) == old_key,
                "blocked source has another other key")
    for src in free:
        b.check(src.key(**new) != old_key and src.key(**old) != old_key, "free sibling shares the listed key")

    def check(result):
        b.check(flip in result.trace["commit"] and flip in result.trace["window_end"], "commit moved")
        b.check(result.trace["tick"][expiry - 1] == expiry_tick, "expiry tick moved")
        inserts = [value for value in records(result, REC_INSERT) if record_key(value) == old_key]
        b.check(len(inserts) == 1 and record_fields(inserts[0])["expiry"] == expiry, "insert of the old key")
        new_keys = {src.key(**new) for src in group} - {old_key}
        b.check(not any(record_key(value) in new_keys for value in records(result, REC_INSERT)),
                "a new-mode key was inserted, so the other key is not what lists")
        for at in timed:
            b.check((ms_before(result, at) < expiry) == (expected[at][0] == RSN_LISTED),
                    f"header in cycle {at} on the wrong side of the expiry")
        for at, (reason, act) in sorted(expected.items()):
            verdict = verdict_at(result, at)
            b.check(reason_of(verdict) == reason and verdict & 3 == act,
                    f"header in cycle {at}: reason {reason_of(verdict)} action {verdict & 3},"
                    f" expected {reason} and {act}")
    b.checks.append(check)
    return expiry_tick


def mode_change_listed(b, threshold=8, block_ms=6):
    b.note("entries listed under one key mode keep blocking through the other key after a key mode commit")
    b.time(0, TIME_BASE_NS, 50_000)
    b.ready(0, 1, 1)
    b.configure(threshold=threshold, block_ms=block_ms, scan_interval=4, mode=mode_word(action=2))
    v4_32, v4_24 = {"v4_prefix24": 0}, {"v4_prefix24": 1}
    v6_64, v6_fold = {"v6_fold128": 0}, {"v6_fold128": 1}

    def sibling(src, bits):
        return Source(b, src.addr ^ b.rng.randrange(1, 1 << bits), src.ipv4, b.rng.getrandbits(136))

    # /32 entry seen through /24 keys
    first = b.source()
    end = listed_across_commit(b, b.done + 10, first, v4_32, v4_24, (2, 3), False, [], [sibling(first, 8)],
                               threshold, block_ms)

    # /24 entry made in the commit cycle
    second = b.source()
    end = listed_across_commit(b, end + 40, second, v4_24, v4_32, (3, 2), True,
                               [sibling(second, 8), sibling(second, 8)], [], threshold, block_ms)

    # /64 entry seen through fold keys
    third = b.source(ipv4=False)
    end = listed_across_commit(b, end + 40, third, v6_64, v6_fold, (2, 3), False, [sibling(third, 64)], [],
                               threshold, block_ms)

    # fold entry made in the commit cycle
    fourth = b.source(ipv4=False)
    end = listed_across_commit(b, end + 40, fourth, v6_fold, v6_64, (3, 2), True, [], [sibling(fourth, 64)],
                               threshold, block_ms)

    # release of every entry
    b.reads(["CNT_INSERT", "CNT_RELEASE", "BL_OCCUPANCY", "CNT_EVT_LOSS"], end + 4 * b.prof.bl_sets + 400)

    def check(result):
        keys = [record_key(value) for value in records(result, REC_INSERT)]
        b.check(keys == [first.key(**v4_32), second.key(**v4_24), third.key(**v6_64), fourth.key(**v6_fold)],
                "insert records")
        b.check(insert_release_pairs(result), "insert without exactly one release")
    b.checks.append(check)


def sw_delete_in_flight(b, threshold=8):
    b.note("a software delete right behind and right before the crossing insert of its key")
    b.time(0, TIME_BASE_NS, 3)
    b.ready(0, 1, 1)
    b.configure(threshold=threshold)
    first = b.source()
    second = b.find(lambda s: s.bl_set() != first.bl_set() and s.sketch_set() != first.sketch_set())
    filler = b.find(lambda s: s.bl_set() not in (first.bl_set(), second.bl_set())
                    and s.sketch_set() not in (first.sketch_set(), second.sketch_set()))
    dsts = first.distinct_dsts(2 * threshold + 6, admitted=(0, threshold))

    # delete right behind the crossing
    start = b.done + 40
    b.sw(OP_BL_DELETE, first.key(), at=start - 30)
    for index in range(30):
        b.header(start - 30 + index, filler.desc(0x0A000000 + index % 3))
    for index in range(threshold):
        b.header(start + index, first.desc(dsts[index]))
    crossing = start + threshold - 1
    gap = crossing + 1
    again = list(range(gap + 1, gap + 1 + threshold + 4))
    for index, at in enumerate(again):
        b.header(at, first.desc(dsts[threshold + index]))
    recrossing = gap + threshold
    b.sw_results(gap + 40)

    # delete right ahead of a crossing
    dsts2 = second.distinct_dsts(threshold + 4)
    cycle = gap + 80
    for index in range(threshold - 1):
        b.header(cycle + index, second.desc(dsts2[index]))
    cycle += threshold - 1
    for index in range(30):
        b.header(cycle + index, filler.desc(0x0A000000 + index % 3))
    b.sw(OP_BL_DELETE, second.key(), at=cycle)
    gap2 = cycle + 30
    b.header(gap2 + 1, second.desc(dsts2[threshold - 1]))
    for index in range(4):
        b.header(gap2 + 2 + index, second.desc(dsts2[threshold + index]))
    b.sw_results(gap2 + 40)
    b.reads(["BL_OCCUPANCY", "CNT_INSERT", "CNT_RELEASE"], gap2 + 60)

    def check(result):
        b.check(gap in result.trace["sw"], f"delete not placed in cycle {gap}")
        b.check(gap2 in result.trace["sw"], f"second delete not placed in cycle {gap2}")
        b.check(reason_of(verdict_at(result, crossing)) == RSN_CROSSING, "no crossing")
        for at in again:
            reason = reason_of(verdict_at(result, at))
            if at < recrossing:
                b.check(reason == RSN_COUNTED, f"header in cycle {at} not counted after the delete")
            elif at == recrossing:
                b.check(reason == RSN_CROSSING, "no second crossing after the delete")
            else:
                b.check(reason == RSN_LISTED, f"header in cycle {at} not listed after the second crossing")
        fields = [record_fields(v) for v in records(result) if record_key(v) == first.key()]
        b.check([(f["kind"], f["cause"]) for f in fields] == [(REC_INSERT, 0), (REC_RELEASE, 3), (REC_INSERT, 0)],
                "records of the first key")
        b.check(fields[0]["way"] == fields[1]["way"] and fields[0]["expiry"] == fields[1]["expiry"],
                "delete did not remove the new entry")
        b.check(reason_of(verdict_at(result, gap2 + 1)) == RSN_CROSSING, "crossing behind the delete failed")
        for index in range(4):
            b.check(reason_of(verdict_at(result, gap2 + 2 + index)) == RSN_LISTED, "source not listed behind the delete")
        second_records = [record_fields(v)["kind"] for v in records(result) if record_key(v) == second.key()]
        b.check(second_records == [REC_INSERT], "records of the second key")
    b.checks.append(check)


def reset_first_cycle(b, threshold=4):
    b.note("a one-cycle reset with records, verdicts, a commit and an op held, then requests in the first cycle")
    inc = 50_000
    b.time(0, TIME_BASE_NS, inc)
    b.ready(0, 1, 0)
    b.configure(threshold=threshold, mode=mode_word(action=3))
    sources = [b.source() for _ in range(6)]
    start = b.done + 5
    for offset in range(240):
        src = sources[offset % 6]
        b.header(start + offset, src.desc(b.random_addr(True)))
    step = start + 60
    b.time(step, TIME_BASE_NS + step * inc + 3_000_000_000, inc)
    held_read = b.read("CNT_INSERT", start + 200)
    sticky_read = b.read("STICKY")
    reset_at = start + 240
    b.ready(reset_at - 20, verdict=0)
    b.sw(OP_BL_READ, sources[0].key(), at=reset_at - 14)
    b.write("MODE", mode_word(v4_prefix24=1, action=2), reset_at - 8)
    b.write("WSALT_LO", 0x5A5A5A5A, reset_at - 6)
    b.write("CTRL", 3, reset_at - 4)
    status_read = b.read("STATUS", reset_at - 2)
    b.stim.rst(reset_at, 1)
    b.ready(reset_at, verdict=1, event=1)

    first = reset_at + 1
    b.wnext = b.rnext = first
    b.header(first, sources[1].desc(0x0A000001))
    b.write("THRESHOLD", threshold, first)
    b.read("STICKY", first)
    b.reads(["THRESHOLD", "ACTIVE_THRESHOLD", "ACTIVE_MODE", "STATUS", "OP_STATUS", "CNT_HEADERS", "CNT_INSERT",
             "BL_OCCUPANCY", "MS_NOW", "EPOCH", "CNT_TIME_STEP", "BSALT_GEN", "WSALT_LO"])
    b.configure(at=first + 30)
    done = first + b.prof.init_done_cycle
    dsts = sources[2].distinct_dsts(threshold)
    for index in range(threshold):
        b.header(done + 2 + index, sources[2].desc(dsts[index]))
    b.reads(["STATUS", "CNT_HEADERS", "CNT_INSERT", "MS_NOW"], done + 40)

    def check(result):
        b.check(read_value(result, held_read) > 0, "no insert record held before the reset")
        b.check(read_value(result, sticky_read) & 4, "time step flag not set before the reset")
        b.check(read_value(result, status_read) & 0b1110 == 0b1110, "commit, salt and op not all pending at reset")
        held = sum(1 for cycle in result.accepts if cycle < reset_at)
        sent = sum(1 for cycle, _ in result.verdicts if cycle < reset_at)
        b.check(held > sent, "no verdict held at reset")
        b.check(not any(cycle < reset_at for cycle, _ in result.events), "record delivered before the reset")
        b.check(("B", first + 1, 0) in result.axi, "write not taken in the first cycle")
        b.check(read_value(result, first) == 0, "sticky flags survived the reset")
        b.check(first + b.prof.init_done_cycle in result.accepts, "first header not accepted at init done")
        b.check(verdict_at(result, first + b.prof.init_done_cycle) >> 6 == 0, "sequence number not restarted")
        b.check(reason_of(verdict_at(result, done + 1 + threshold)) == RSN_CROSSING, "no crossing after reset")
        b.check(len(result.events) == 1, "records other than the new insert after the reset")
    b.checks.append(check)


def op_result(value):
    return (value >> 4) & 0xF


def epoch_at(result, cycle):
    return sum(1 for end in result.trace["window_end"] if end < cycle)


def sketch_read(b, key, at):
    """Sketch read of key, then its OP_STATUS and OP_RES_SLOT reads. Returns the cycles of those two reads."""
    b.sw(OP_SK_READ, key, at=at)
    last = b.sw_results(b.wnext + 24, slot=True)
    return last - 12, last - 8


def full_blacklist_set(b, cycle, fillers, short_ms=None):
    """Software inserts of the fillers, the last one with its own block time when short_ms is given."""
    for index, src in enumerate(fillers):
        arg = short_ms if short_ms is not None and index == len(fillers) - 1 else 0
        cycle = b.sw(OP_BL_INSERT, src.key(), cycle, arg=arg) + 16
    return cycle


def port_admission(b, threshold=8):
    b.note("two sources send to port 443 in port mode and are admitted on their own keys")
    b.time(0, TIME_BASE_NS, 50_000)
    b.ready(0, 1, 1)
    b.configure(threshold=threshold, mode=mode_word(field=FIELD_PORT))
    server = b.random_addr(True)
    first = b.find(lambda s: s.admitted(server, field=FIELD_PORT, dst_port=443))
    second = b.find(lambda s: s.sketch_set() != first.sketch_set()
                    and not s.admitted(server, field=FIELD_PORT, dst_port=443))
    bit_443 = first.bit(server, field=FIELD_PORT, dst_port=443)
    b.check(second.bit(server, field=FIELD_PORT, dst_port=443) == bit_443, "port bit depends on the source")
    other = None
    while other is None:
        port = b.rng.randrange(1024, 65536)
        if (second.admitted(server, field=FIELD_PORT, dst_port=port)
                and not first.admitted(server, field=FIELD_PORT, dst_port=port)
                and first.bit(server, field=FIELD_PORT, dst_port=port) != bit_443):
            other = port

    # port 443 from both, the second source refused on every revisit
    start = b.done + 10
    plan = [(first, 443, RSN_COUNTED), (second, 443, RSN_UNTRACKED), (second, 443, RSN_UNTRACKED)]
    for index, (src, port, _) in enumerate(plan):
        b.header(start + index, src.desc(server, dst_port=port))
    empty_status, _ = sketch_read(b, second.key(), start + 10)

    # the other port admits the second source, which then counts its earlier port too
    later = b.wnext + 40
    plan_later = [(first, other, RSN_COUNTED), (second, other, RSN_COUNTED), (second, 443, RSN_COUNTED),
                  (first, 443, RSN_COUNTED)]
    for index, (src, port, _) in enumerate(plan_later):
        b.header(later + index, src.desc(server, dst_port=port))
    first_status, first_slot = sketch_read(b, first.key(), later + 10)
    second_status, second_slot = sketch_read(b, second.key(), b.rnext + 10)

    def check(result):
        for offset, (_, _, reason) in enumerate(plan):
            verdict = verdict_at(result, start + offset)
            b.check(reason_of(verdict) == reason and verdict & 3 == 0, f"port 443 header {offset}: reason")
        for offset, (_, _, reason) in enumerate(plan_later):
            verdict = verdict_at(result, later + offset)
            b.check(reason_of(verdict) == reason and verdict & 3 == 0, f"later header {offset}: reason")
        b.check(op_result(read_value(result, empty_status)) == RES_NOT_FOUND, "refused source holds a slot")
        for status, slot in ((first_status, first_slot), (second_status, second_slot)):
            b.check(op_result(read_value(result, status)) == RES_OK, "admitted source holds no slot")
            b.check(read_value(result, slot) & 0xFF == 2, "slot does not hold both ports")
        b.check(not records(result), "records from counted headers")
    b.checks.append(check)


def sweep_admission(b, distinct=64, lowest_first=3):
    b.note("an in-order sweep of 10.0.0.0/25 under a converted threshold, untracked until its first admitted"
           " address and blocked after")
    import accuracy
    threshold = accuracy.ones_threshold(distinct, b.prof.bm_bits)
    b.time(0, TIME_BASE_NS, 50_000)
    b.ready(0, 1, 1)
    b.configure(threshold=threshold, mode=mode_word(action=2))
    sweep = [0x0A000000 + index for index in range(128)]

    def first_admitted(src):
        for index, dst in enumerate(sweep):
            if src.admitted(dst):
                return index
        return None

    scanner = b.find(lambda s: (first_admitted(s) or 0) >= lowest_first)
    first = first_admitted(scanner)
    b.note(f"threshold {threshold}, first admitted address 10.0.0.{first}")
    admitted = [index for index, dst in enumerate(sweep) if scanner.admitted(dst)]
    b.check(len(admitted) == 16, f"{len(admitted)} of the sweep admitted")
    b.check(len({scanner.bit(dst) for dst in sweep}) == 128, "sweep bits not distinct")
    crossing_index = first + threshold - 1
    b.check(crossing_index < 127, "sweep too short to cross")
    start = b.done + 10
    for index, dst in enumerate(sweep):
        b.header(start + index, scanner.desc(dst))
    b.reads(["CNT_INSERT", "CNT_DROP", "BL_OCCUPANCY"], start + 200)

    def check(result):
        for index in range(128):
            verdict = verdict_at(result, start + index)
            if index < first:
                expected, action = RSN_UNTRACKED, 0
            elif index < crossing_index:
                expected, action = RSN_COUNTED, 0
            elif index == crossing_index:
                expected, action = RSN_CROSSING, 2
            else:
                expected, action = RSN_LISTED, 2
            b.check(reason_of(verdict) == expected and verdict & 3 == action,
                    f"sweep address {index}: reason {reason_of(verdict)}, expected {expected}")
        keys = [record_key(value) for value in records(result, REC_INSERT)]
        b.check(keys == [scanner.key()], "insert records")
    b.checks.append(check)


def refused_across_windows(b, threshold=6, short_ms=8):
    b.note("a scanner refused by a full blacklist set stays blocked across window ends and inserts once"
           " when a way expires")
    b.time(0, TIME_BASE_NS, 50_000)
    b.ready(0, 1, 1)
    b.configure(threshold=threshold, window_ms=1, block_ms=1000, mode=mode_word(action=2))
    # a set the scanner will not reach during the test
    scanner = b.find(lambda s: s.bl_set() >= b.prof.bl_sets // 2)
    target = scanner.bl_set()
    fillers = [b.find(lambda s: s.bl_set() == target) for _ in range(4)]
    b.check(len({src.key() for src in fillers + [scanner]}) == 5, "keys not distinct")
    filled = full_blacklist_set(b, b.done, fillers, short_ms)
    b.read("BL_OCCUPANCY", filled)

    probe = b.probe(filled + 100)
    start = first_window_end(probe, filled + 4) + 2
    dsts = scanner.distinct_dsts(threshold + 120)
    for index in range(threshold):
        b.header(start + index, scanner.desc(dsts[index]))
    crossing = start + threshold - 1
    probe = b.probe(crossing + 20 * (short_ms + 4))
    short = [record_fields(v) for v in records(probe, REC_INSERT) if record_key(v) == fillers[-1].key()]
    b.check(len(short) == 1, "short entry not inserted")
    expiry = short[0]["expiry"]
    expiry_tick = probe.trace["tick"][expiry - 1]

    # headers every third cycle leave room for sketch reads, then every cycle around the expiry tick
    retries = list(range(crossing + 1, expiry_tick - 3, 3)) + list(range(expiry_tick - 3, expiry_tick + 5))
    for index, at in enumerate(retries):
        b.header(at, scanner.desc(dsts[threshold + index % 120]))
    success = expiry_tick + 1
    probe = b.probe(expiry_tick + 40)
    ends = [end for end in probe.trace["window_end"] if crossing < end < success]
    b.check(len(ends) >= 4, f"only {len(ends)} window ends between the refusal and the free way")
    held_status, held_slot = sketch_read(b, scanner.key(), ends[2] + 8)
    freed_status, _ = sketch_read(b, scanner.key(), expiry_tick + 20)
    b.reads(["CNT_OVERFLOW", "CNT_INSERT", "BL_OCCUPANCY"], b.rnext + 20)

    def check(result):
        b.check(result.trace["tick"][expiry - 1] == expiry_tick, "expiry tick moved")
        verdict = verdict_at(result, crossing)
        b.check(reason_of(verdict) == RSN_REFUSED and verdict & 3 == 2, "crossing into the full set not refused")
        for at in retries:
            verdict = verdict_at(result, at)
            if at < success:
                expected = RSN_REPORTED
            elif at == success:
                expected = RSN_CROSSING
            else:
                expected = RSN_LISTED
            b.check(reason_of(verdict) == expected and verdict & 3 == 2,
                    f"header in cycle {at} (epoch {epoch_at(result, at)}): reason {reason_of(verdict)}")
        own = [record_fields(v) for v in records(result) if record_key(v) == scanner.key()]
        b.check([(f["kind"], f["cause"]) for f in own] == [(REC_OVERFLOW, 0), (REC_INSERT, 2)],
                "records of the scanner")
        released = [record_fields(v) for v in records(result, REC_RELEASE)]
        b.check(len(released) == 1 and released[0]["key"] == fillers[-1].key() and released[0]["cause"] == 2,
                "release of the expired way")
        b.check(own[1]["way"] == released[0]["way"], "insert not in the freed way")
        injected = [cycle for cycle in result.trace["sw"] if ends[2] < cycle < ends[3]]
        b.check(len(injected) == 1, "sketch read not in the window after the second window end")
        slot = read_value(result, held_slot)
        b.check(op_result(read_value(result, held_status)) == RES_OK and slot >> 8 & 1, "reported slot not held")
        b.check(slot >> 16 & 0xFF == epoch_at(result, injected[0]) & 0xFF, "reported slot not restamped")
        b.check(op_result(read_value(result, freed_status)) == RES_NOT_FOUND, "slot not freed by the insert")
    b.checks.append(check)


def reported_slot_retired(b, threshold=6, cycles_per_ms=625):
    b.note("a refused source stops sending, its reported slot is held below age 128 and retired by the scanner"
           " before its stamp comes round again")
    inc = 1_000_000 // cycles_per_ms
    b.time(0, TIME_BASE_NS, inc)
    b.ready(0, 1, 1)
    b.configure(threshold=threshold, window_ms=1, scan_interval=4, mode=mode_word(action=2))
    scanner = b.source()
    target = scanner.bl_set()
    fillers = [b.find(lambda s: s.bl_set() == target) for _ in range(4)]
    b.check(len({src.key() for src in fillers + [scanner]}) == 5, "keys not distinct")
    filled = full_blacklist_set(b, b.done, fillers)
    dsts = scanner.distinct_dsts(threshold + 1, admitted=(0, threshold))
    refused_dst = None
    while refused_dst is None:
        candidate = b.random_addr(True)
        if not scanner.admitted(candidate) and scanner.bit(candidate) not in {scanner.bit(d) for d in dsts}:
            refused_dst = candidate

    probe = b.probe(filled + 2 * cycles_per_ms)
    start = first_window_end(probe, filled + 4) + 10
    for index in range(threshold):
        b.header(start + index, scanner.desc(dsts[index]))
    crossing = start + threshold - 1
    stamp_epoch = epoch_at(probe, crossing)

    # one window before the slot reaches age 128, and the window in which its stamp comes round again
    horizon = crossing + 260 * cycles_per_ms
    probe = b.probe(horizon)
    ends = probe.trace["window_end"]
    last_held = ends[stamp_epoch + 126] + cycles_per_ms // 3
    held_status, held_slot = sketch_read(b, scanner.key(), last_held)
    wrapped = ends[stamp_epoch + 255] + cycles_per_ms // 3
    gone_status, _ = sketch_read(b, scanner.key(), wrapped)
    again = b.rnext + 20
    b.header(again, scanner.desc(refused_dst))
    b.header(again + 1, scanner.desc(dsts[threshold]))
    b.reads(["STICKY", "CNT_OVERFLOW", "CNT_INSERT"], again + 40)

    def check(result):
        sk_set = scanner.sketch_set()
        verdict = verdict_at(result, crossing)
        b.check(reason_of(verdict) == RSN_REFUSED and verdict & 3 == 2, "crossing into the full set not refused")
        reads = [cycle for cycle in result.trace["sw"] if cycle > crossing]
        b.check(epoch_at(result, reads[0]) - stamp_epoch == 127, "first sketch read not at age 127")
        b.check(epoch_at(result, reads[1]) - stamp_epoch == 256, "second sketch read not at age 256")
        slot = read_value(result, held_slot)
        b.check(op_result(read_value(result, held_status)) == RES_OK and slot >> 8 & 1, "reported slot not held")
        b.check(slot >> 16 & 0xFF == stamp_epoch & 0xFF, "stamp changed while the source was quiet")
        visits = [entry[0] for entry in result.trace["scan"]
                  if entry[1] == sk_set and epoch_at(result, entry[0]) - stamp_epoch >= 128]
        b.check(visits and visits[0] < reads[1], "no scan visit at age 128 before the stamp came round")
        b.check(op_result(read_value(result, gone_status)) == RES_NOT_FOUND, "retired slot found")
        verdict = verdict_at(result, again)
        b.check(reason_of(verdict) == RSN_UNTRACKED and verdict & 3 == 0, "source not untracked after retirement")
        verdict = verdict_at(result, again + 1)
        b.check(reason_of(verdict) == RSN_COUNTED and verdict & 3 == 0, "source not counted afresh")
        b.check(read_value(result, again + 40) & 2 == 0, "overdue flag set")
        own = [record_fields(v)["kind"] for v in records(result) if record_key(v) == scanner.key()]
        b.check(own == [REC_OVERFLOW], "records of the refused source")
    b.checks.append(check)


def sweep_unaligned(b, distinct=64, cycles_per_ms=400, within=31):
    b.note("192.0.2.1 sweeps 10.0.0.192 to 10.0.1.63 under a window salt with W[7:4] = 1, admitted within its"
           " first 31 addresses and blocked")
    import accuracy
    threshold = accuracy.ones_threshold(distinct, b.prof.bm_bits)
    b.time(0, TIME_BASE_NS, 1_000_000 // cycles_per_ms)
    b.ready(0, 1, 1)
    b.configure(threshold=threshold, window_ms=1, mode=mode_word(action=2))
    salt = 0x9E37_79B9_7F4A_7C15
    b.check((salt >> 4) & 0xF == 1, "salt does not select the second field rotation")
    staged = b.write("WSALT_LO", salt & MASK32, b.done)
    b.write("WSALT_HI", salt >> 32, staged)
    staged = b.write("CTRL", 2, staged)
    probe = b.probe(staged + 3 * cycles_per_ms)
    flip = first_window_end(probe, staged + 1)
    b.check(flip in probe.trace["wsalt_flip"], "salt did not flip at the first window end")

    scanner = Source(b, 0xC000_0201, True, b.rng.getrandbits(136))
    sweep = [0x0A00_00C0 + index for index in range(128)]
    admitted = [index for index, dst in enumerate(sweep) if scanner.admitted(dst, salt)]
    first = admitted[0]
    b.note(f"threshold {threshold}, first admitted address at sweep index {first}")
    b.check(first < within, f"first admitted address at index {first}")
    bits = set()
    crossing_index = None
    for index in range(first, 128):
        bits.add(scanner.bit(sweep[index], salt))
        if len(bits) == threshold:
            crossing_index = index
            break
    b.check(crossing_index is not None, "sweep never reaches the threshold")
    start = flip + 10
    for index, dst in enumerate(sweep):
        b.header(start + index, scanner.desc(dst))
    b.check(epoch_at(probe, start) == epoch_at(probe, start + 200), "sweep crosses a window end")
    b.reads(["CNT_INSERT", "CNT_DROP", "BL_OCCUPANCY"], start + 200)

    def check(result):
        b.check(flip in result.trace["wsalt_flip"], "salt flip moved")
        for index in range(128):
            verdict = verdict_at(result, start + index)
            if index < first:
                expected, action = RSN_UNTRACKED, 0
            elif index < crossing_index:
                expected, action = RSN_COUNTED, 0
            elif index == crossing_index:
                expected, action = RSN_CROSSING, 2
            else:
                expected, action = RSN_LISTED, 2
            b.check(reason_of(verdict) == expected and verdict & 3 == action,
                    f"sweep address {index}: reason {reason_of(verdict)}, expected {expected}")
        keys = [record_key(value) for value in records(result, REC_INSERT)]
        b.check(keys == [scanner.key()], "insert records")
    b.checks.append(check)


def distinct_ports(src, server, count):
    """Ports of distinct bitmap bits, the first one admitted for src."""
    rng = src.builder.rng
    used = set()
    out = []
    while len(out) < count:
        port = rng.randrange(1, 65536)
        bit = src.bit(server, field=FIELD_PORT, dst_port=port)
        if bit in used or (not out and not src.admitted(server, field=FIELD_PORT, dst_port=port)):
            continue
        used.add(bit)
        out.append(port)
    return out


def refused_other_protocol(b, threshold=6, icmp=1):
    b.note("port mode, a scanner refused by a full blacklist set is blocked on ICMP headers too, across window"
           " ends, and inserts from an ICMP header once a way is deleted")
    b.time(0, TIME_BASE_NS, 50_000)
    b.ready(0, 1, 1)
    b.configure(threshold=threshold, window_ms=1, block_ms=1000, mode=mode_word(field=FIELD_PORT, action=2))
    # a set the scanner will not reach during the test
    scanner = b.find(lambda s: s.bl_set() >= b.prof.bl_sets // 2)
    target = scanner.bl_set()
    fillers = [b.find(lambda s: s.bl_set() == target) for _ in range(4)]
    bystander = b.find(lambda s: s.sketch_set() != scanner.sketch_set())
    b.check(len({src.key() for src in fillers + [scanner, bystander]}) == 6, "keys not distinct")
    filled = full_blacklist_set(b, b.done, fillers)
    server = b.random_addr(True)
    ports = distinct_ports(scanner, server, threshold)

    probe = b.probe(filled + 100)
    start = first_window_end(probe, filled + 4) + 2
    plan = {start: (scanner, 0, icmp, RSN_NOT_COUNTED, 0), start + 1: (bystander, 0, icmp, RSN_NOT_COUNTED, 0)}
    for index, port in enumerate(ports):
        plan[start + 2 + index] = (scanner, port, 6, RSN_COUNTED, 0)
    crossing = start + 1 + threshold
    plan[crossing] = (scanner, ports[-1], 6, RSN_REFUSED, 2)

    # ICMP from the scanner in every third cycle over three window ends, one bystander header per window
    probe = b.probe(crossing + 200)
    ends = [end for end in probe.trace["window_end"] if end > crossing][:3]
    for at in range(crossing + 1, ends[2] + 10, 3):
        plan[at] = (scanner, 0, icmp, RSN_REPORTED, 2)
    for end in ends:
        plan[end + 2] = (bystander, 0, icmp, RSN_NOT_COUNTED, 0)
    deleted = b.sw(OP_BL_DELETE, fillers[0].key(), ends[2] + 12)
    retry = deleted + 20
    plan[retry] = (scanner, 0, icmp, RSN_CROSSING, 2)
    plan[retry + 1] = (scanner, 0, 17, RSN_LISTED, 2)
    plan[retry + 2] = (scanner, 0, icmp, RSN_LISTED, 2)
    for at, (src, port, protocol, _, _) in sorted(plan.items()):
        b.header(at, src.desc(server, dst_port=port, protocol=protocol))
    b.reads(["CNT_OVERFLOW", "CNT_INSERT", "CNT_DROP"], retry + 40)

    def check(result):
        b.check(all(end in result.trace["window_end"] for end in ends[:-1]), "window ends moved")
        for at, (_, _, _, reason, action) in sorted(plan.items()):
            verdict = verdict_at(result, at)
            b.check(reason_of(verdict) == reason and verdict & 3 == action,
                    f"header in cycle {at}: reason {reason_of(verdict)} action {verdict & 3},"
                    f" expected {reason} and {action}")
        own = [record_fields(v) for v in records(result) if record_key(v) == scanner.key()]
        b.check([(f["kind"], f["cause"]) for f in own] == [(REC_OVERFLOW, 0), (REC_INSERT, 2)],
                "records of the scanner")
    b.checks.append(check)


def two_reported_one_set(b, threshold=6, cycles_per_ms=40):
    b.note("two refused scanners hold both ways of one sketch set, an admitted miss of a third source leaves"
           " both and is untracked, in the window of the crossings and the next")
    b.time(0, TIME_BASE_NS, 1_000_000 // cycles_per_ms)
    b.ready(0, 1, 1)
    b.configure(threshold=threshold, window_ms=1, block_ms=1000, mode=mode_word(action=3))
    # a set the scanner will not reach during the test
    first = b.find(lambda s: s.bl_set() >= b.prof.bl_sets // 2)
    second = b.partner(first)
    third = b.partner(first, blacklist=False)
    b.check(second.sketch_set() == third.sketch_set() == first.sketch_set(), "sources not in one sketch set")
    b.check(second.bl_set() == first.bl_set(), "scanners not in one blacklist set")
    fillers = [b.find(lambda s: s.bl_set() == first.bl_set()) for _ in range(4)]
    b.check(len({src.key() for src in fillers + [first, second, third]}) == 7, "keys not distinct")
    filled = full_blacklist_set(b, b.done, fillers)

    probe = b.probe(filled + 4 * cycles_per_ms)
    start = first_window_end(probe, filled + 4) + 2
    plan = {}
    for offset, src in ((0, first), (8, second)):
        for index, dst in enumerate(src.distinct_dsts(threshold)):
            reason, action = (RSN_REFUSED, 3) if index == threshold - 1 else (RSN_COUNTED, 0)
            plan[start + offset + index] = (src, dst, reason, action)
    third_dsts = [third.admitted_addr() for _ in range(3)]
    plan[start + 18] = (third, third_dsts[0], RSN_UNTRACKED, 0)
    plan[start + 20] = (third, third_dsts[1], RSN_UNTRACKED, 0)
    plan[start + 22] = (first, b.random_addr(True), RSN_REPORTED, 3)
    plan[start + 24] = (second, b.random_addr(True), RSN_REPORTED, 3)
    probe = b.probe(start + 4 * cycles_per_ms)
    following = first_window_end(probe, start + 25)
    plan[following + 2] = (third, third_dsts[2], RSN_UNTRACKED, 0)
    plan[following + 4] = (first, b.random_addr(True), RSN_REPORTED, 3)
    plan[following + 6] = (second, b.random_addr(True), RSN_REPORTED, 3)
    plan[following + 8] = (third, third_dsts[0], RSN_UNTRACKED, 0)
    for at, (src, dst, _, _) in sorted(plan.items()):
        b.header(at, src.desc(dst))
    first_status, first_slot = sketch_read(b, first.key(), following + 12)
    second_status, second_slot = sketch_read(b, second.key(), b.rnext + 4)
    third_status, _ = sketch_read(b, third.key(), b.rnext + 4)

    def check(result):
        b.check(following in result.trace["window_end"], "window end moved")
        for at, (_, _, reason, action) in sorted(plan.items()):
            verdict = verdict_at(result, at)
            b.check(reason_of(verdict) == reason and verdict & 3 == action,
                    f"header in cycle {at}: reason {reason_of(verdict)} action {verdict & 3},"
                    f" expected {reason} and {action}")
        ways = set()
        for status, slot in ((first_status, first_slot), (second_status, second_slot)):
            value = read_value(result, status)
            b.check(op_result(value) == RES_OK and read_value(result, slot) >> 8 & 1, "reported slot lost")
            ways.add(value >> 8 & 3)
        b.check(ways == {0, 1}, "scanners do not hold both ways")
        b.check(op_result(read_value(result, third_status)) == RES_NOT_FOUND, "third source holds a slot")
        overflows = [record_key(v) for v in records(result, REC_OVERFLOW)]
        b.check(overflows == [first.key(), second.key()], "overflow records")
        b.check(not records(result, REC_INSERT)[4:], "insert records after the fill")
    b.checks.append(check)


def check_plan(b, result, plan):
    for at, (_, _, reason, action) in sorted(plan.items()):
        verdict = verdict_at(result, at)
        b.check(reason_of(verdict) == reason and verdict & 3 == action,
                f"header in cycle {at}: reason {reason_of(verdict)} action {verdict & 3},"
                f" expected {reason} and {action}")


def slot_read(b, key, at):
    """Sketch read of key, then its result reads. Returns the cycles of the OP_STATUS, OP_RES_SLOT and
    OP_RES_BITMAP reads."""
    b.sw(OP_SK_READ, key, at=at)
    last = b.sw_results(b.wnext + 24, slot=True)
    return last - 12, last - 8, [last - 6, last - 4, last - 2, last]


def slot_found(result, reads):
    """Way, ones-count, reported flag and bitmap that a sketch read found, or None."""
    status, slot, bitmap = reads
    value = read_value(result, status)
    if value & 3 != 2:
        raise ScenarioError(f"sketch read not done by cycle {status}")
    if op_result(value) != RES_OK:
        return None
    slot_value = read_value(result, slot)
    words = sum(read_value(result, cycle) << 32 * index for index, cycle in enumerate(bitmap))
    return {"way": value >> 8 & 3, "count": slot_value & 0xFF, "reported": slot_value >> 8 & 1, "bitmap": words}


def bits_of(src, dsts):
    out = 0
    for dst in dsts:
        out |= 1 << src.bit(dst)
    return out


def one_set(b, first, count):
    """first and count partners in its sketch set, with distinct keys and fingerprints."""
    group = [first]
    while len(group) < count + 1:
        other = b.partner(first, blacklist=False)
        if (other.key() not in {src.key() for src in group}
                and other.fingerprint() not in {src.fingerprint() for src in group}):
            group.append(other)
    b.check(len({src.sketch_set() for src in group}) == 1, "sources not in one sketch set")
    return group


def window_starts(b, count, cycles_per_ms):
    probe = b.probe(b.done + (count + 2) * cycles_per_ms)
    ends = [end for end in probe.trace["window_end"] if end > b.done]
    b.check(len(ends) > count, "too few window ends")
    return ends[:count + 1]


def reported_group(b, count):
    """count sources in distinct sketch sets and one blacklist set that the scanner will not reach during
    the test, and four fillers of that blacklist set."""
    first = b.find(lambda s: s.bl_set() >= b.prof.bl_sets // 2)
    target = first.bl_set()
    out = [first]
    while len(out) < count:
        used = {src.sketch_set() for src in out}
        out.append(b.find(lambda s: s.bl_set() == target and s.sketch_set() not in used))
    fillers = [b.find(lambda s: s.bl_set() == target) for _ in range(4)]
    return out, fillers


BLOCKING = (RSN_LISTED, RSN_CROSSING, RSN_REFUSED, RSN_REPORTED)


class SetSlots:
    """Expected ways and claim of one sketch set within one window, item by item. A crossing lists its
    source, except for the sources in refused, whose crossings are refused and leave the slot reported."""

    ACTIVITY_MAX = 3
    CLAIM_BITS = 4

    def __init__(self, threshold, refused=()):
        self.threshold = threshold
        self.refused = {src.key() for src in refused}
        self.listed = set()
        self.ways = [None, None]
        self.claim = None

    def way_of(self, src):
        for way, slot in enumerate(self.ways):
            if slot is not None and slot["src"].key() == src.key():
                return way
        return None

    def count(self, way):
        return self.ways[way]["bitmap"].bit_count() if self.ways[way] else 0

    def activity(self, way):
        return self.ways[way]["activity"] if self.ways[way] else 0

    def established(self, way):
        return self.ways[way]["reported"] or self.count(way) >= self.threshold // 3

    def tag(self, src):
        return src.fingerprint() & ((1 << self.CLAIM_BITS) - 1)

    def claimed(self, src):
        return self.claim is not None and self.claim == self.tag(src)

    def choice(self):
        """Way that an admitted miss takes and whether it is refused, or None when both ways are reported."""
        if None in self.ways:
            return self.ways.index(None), False
        clear = [way for way in (0, 1) if not self.ways[way]["reported"]]
        established = [way for way in (0, 1) if self.established(way)]
        if not clear:
            return None, False
        if len(clear) == 1:
            way = clear[0]
        elif len(established) == 1:
            way = 1 - established[0]
        elif self.activity(0) != self.activity(1):
            way = 0 if self.activity(0) < self.activity(1) else 1
        elif not established and self.activity(0) == 0:
            way = 1 if self.ways[0]["newest"] else 0
        else:
            way = 0 if self.count(0) <= self.count(1) else 1
        return way, self.activity(way) > 0

    def header(self, src, dst):
        """Verdict reason of a header and whether it writes the set."""
        if src.key() in self.listed:
            return RSN_LISTED, False
        bit = 1 << src.bit(dst)
        way = self.way_of(src)
        if way is not None:
            slot = self.ways[way]
            if slot["reported"]:
                return RSN_REPORTED, False
            new = not slot["bitmap"] & bit
            if new:
                slot["bitmap"] |= bit
                slot["activity"] = min(self.ACTIVITY_MAX, slot["activity"] + 1)
                slot["dsts"].append(dst)
            if self.count(way) >= self.threshold:
                return self.crossing(way)
            return RSN_COUNTED, new
        admitted = src.admitted(dst)
        if not admitted and not self.claimed(src):
            return RSN_UNTRACKED, False
        way, refused = self.choice()
        if way is None:
            return RSN_UNTRACKED, False
        free = self.ways[way] is None
        other = self.ways[1 - way]
        if refused:
            if not admitted and self.established(1 - way):
                return RSN_UNTRACKED, False
            if self.established(1 - way) and not self.established(way):
                self.ways[way]["activity"] = 0
            else:
                self.ways[way]["activity"] -= 1
            self.claim = self.tag(src)
            return RSN_UNTRACKED, True

        # take or replacement
        start = 0
        if other is not None:
            if free:
                other["activity"] = min(other["activity"], 1)
                start = other["activity"]
            else:
                other["activity"] = max(0, other["activity"] - 1)
            other["newest"] = False
        self.claim = None
        self.ways[way] = {"src": src, "bitmap": bit, "activity": start, "newest": True, "reported": False,
                          "dsts": [dst]}
        if self.count(way) >= self.threshold:
            return self.crossing(way)
        return RSN_COUNTED, True

    def crossing(self, way):
        slot = self.ways[way]
        if slot["src"].key() in self.refused:
            slot["reported"] = True
            return RSN_REFUSED, True
        self.listed.add(slot["src"].key())
        self.ways[way] = None
        return RSN_CROSSING, True

    def insert(self, src, dsts):
        """Software sketch insert of the bits of dsts. Returns the way it writes."""
        way = self.way_of(src)
        if way is None:
            way = self.ways.index(None) if None in self.ways else (0 if self.count(0) <= self.count(1) else 1)
        self.ways[way] = {"src": src, "bitmap": bits_of(src, dsts), "activity": 0, "newest": False,
                          "reported": False, "dsts": list(dsts)}
        return way

    def delete(self, src):
        self.ways[self.way_of(src)] = None

    def slot(self, src):
        """What a sketch read of src finds, in the form of slot_found."""
        way = self.way_of(src)
        if way is None:
            return None
        return {"way": way, "count": self.count(way), "reported": int(self.ways[way]["reported"]),
                "bitmap": self.ways[way]["bitmap"]}

    def fresh_dst(self, src):
        """A destination of a bit that src does not hold, admitted when src holds no way."""
        way = self.way_of(src)
        held = self.ways[way]["bitmap"] if way is not None else 0
        while True:
            dst = src.builder.random_addr(src.ipv4)
            if held >> src.bit(dst) & 1:
                continue
            if way is None and not src.admitted(dst):
                continue
            return dst

    def repeat_dst(self, src):
        return self.ways[self.way_of(src)]["dsts"][0]


class SlotPlan:
    """Headers in acceptance order, each with the verdict and the sketch write that SetSlots expects."""

    def __init__(self, action):
        self.action = action
        self.plan = {}
        self.writes = {}
        self.last = -1

    def send(self, slots, at, src, dst):
        if at <= self.last:
            raise ScenarioError(f"header in cycle {at} planned after cycle {self.last}")
        self.last = at
        reason, wrote = slots.header(src, dst)
        self.plan[at] = (src, dst, reason, self.action if reason in BLOCKING else 0)
        self.writes[at] = wrote
        return reason

    def of(self, src, first=0, last=None):
        return [(at, entry[2]) for at, entry in sorted(self.plan.items())
                if entry[0] is src and at >= first and (last is None or at < last)]

    def stimulus(self, b):
        for at, (src, dst, _, _) in sorted(self.plan.items()):
            b.header(at, src.desc(dst))

    def check(self, b, result):
        check_plan(b, result, self.plan)
        items = {item.cycle: item for item in result.items if item.kind == "hdr"}
        for at, wrote in sorted(self.writes.items()):
            b.check(items[at].sk_write == wrote,
                    f"header in cycle {at}: sketch write {items[at].sk_write}, expected {wrote}")


def play(slots, hdrs, cycle, group, steps, spacing=1):
    """Headers of group members, one every spacing cycles. A step (index, n) sends n destinations of bits
    that the source does not hold, admitted while it holds no way, and (index, 0) repeats a bit it holds.
    Returns the next cycle and the outcome of every admitted miss in order: R refused, T0 or T1 the way
    taken, U untracked."""
    outcomes = ""
    for index, count in steps:
        src = group[index]
        for _ in range(max(count, 1)):
            way = slots.way_of(src)
            dst = slots.repeat_dst(src) if count == 0 else slots.fresh_dst(src)
            hdrs.send(slots, cycle, src, dst)
            if way is None and src.key() not in slots.listed:
                taken = slots.way_of(src)
                outcomes += f"T{taken}" if taken is not None else "R" if hdrs.writes[cycle] else "U"
            cycle += spacing
    return cycle, outcomes


def read_slots(b, slots, sources, at):
    """Sketch reads of sources from cycle at, each with the slot that slots expects now. Returns the
    reads and the first cycle after them."""
    reads = []
    for src in sources:
        reads.append((src, slot_read(b, src.key(), at), slots.slot(src)))
        at = b.rnext + 4
    return reads, at


def check_slots(b, result, reads, label):
    for src, cycles, expected in reads:
        found = slot_found(result, cycles)
        b.check(found == expected, f"{label}: sketch read of key {src.key():x} found {found}, expected {expected}")


def passing_miss(slots, passers, turn):
    """The next passing source in turn that holds no way of the set."""
    for step in range(len(passers)):
        src = passers[(turn + step) % len(passers)]
        if slots.way_of(src) is None:
            return src
    raise ScenarioError("every passing source holds a way")


def weaker_way_scanner(b, threshold=20, benign_ones=4, benign_every=16):
    b.note("a young scanner slot of 3 ones keeps its way beside a benign slot of 5 ones that set fewer new"
           " bits since the last replacement, and a late scanner takes a way from two benign holders at its"
           " first admitted miss or through its claim at the next header, each keeping its way among passing"
           " sources and crossing")
    b.time(0, TIME_BASE_NS, 3)
    b.ready(0, 1, 1)
    b.configure(threshold=threshold, mode=mode_word(action=2))
    b.keep_items = True
    hdrs = SlotPlan(2)
    group = one_set(b, b.source(), 5)
    benign, scanner, passers = group[0], group[1], group[2:]
    slots = SetSlots(threshold)

    # benign way 0, then way 1 replaced three times, each lowering the benign activity
    steps = [(0, 1), (2, 1), (0, benign_ones - 1), (3, 1), (4, 1), (1, 1)]
    cycle, seen = play(slots, hdrs, b.done + 10, group, steps)
    b.check(seen == "T0T1T1T1T1" and slots.activity(0) == 0, f"set up as {seen}")

    # young scanner beside the benign way
    cycle, seen = play(slots, hdrs, cycle, group, [(0, 1), (1, 2), (5, 1), (5, 1)])
    b.check(seen == "RT0" and slots.way_of(scanner) == 1 and slots.count(1) == 3 and slots.way_of(benign) is None,
            "young scanner slot not kept beside the benign way")
    early, at = read_slots(b, slots, [scanner, benign] + passers, cycle + 20)

    # scanner among passing sources
    cycle = at + 20
    crossing = None
    turn = 0
    outcomes = ""
    for index in range(threshold):
        holder = slots.ways[0]["src"] if slots.ways[0] else None
        if index % 4 == 3 and holder in passers:
            hdrs.send(slots, cycle, holder, slots.fresh_dst(holder))
            cycle += 1
        if hdrs.send(slots, cycle, scanner, slots.fresh_dst(scanner)) == RSN_CROSSING:
            crossing = cycle
            break
        cycle += 1
        for _ in range(1 + index % 3):
            src = passing_miss(slots, passers, turn)
            turn += 1
            cycle, seen = play(slots, hdrs, cycle, group, [(group.index(src), 1)])
            outcomes += seen
    b.check(crossing is not None, "scanner does not cross")
    b.check(all(reason == RSN_COUNTED for _, reason in hdrs.of(scanner, last=crossing)), "scanner lost its way")
    b.check("R" in outcomes and "T0" in outcomes and "T1" not in outcomes,
            f"passing misses {outcomes}, expected refusals and replacements of way 0 only")

    # listed, and the freed way taken
    hdrs.send(slots, crossing + 1, scanner, slots.fresh_dst(scanner))
    cycle, seen = play(slots, hdrs, crossing + 2, group, [(group.index(passing_miss(slots, passers, turn)), 1)])
    b.check(seen == "T1", "freed way not taken")
    late, at = read_slots(b, slots, [benign, scanner] + passers, cycle + 30)

    # late scanner in a second set
    used = scanner.sketch_set()
    others = one_set(b, b.find(lambda s: s.sketch_set() != used), 2)
    slots_b = SetSlots(threshold)
    cycle, seen = play(slots_b, hdrs, at + 20, others, [(0, 1), (1, 1), (0, 2), (1, 1)])
    b.check(seen == "T0T1", f"second set up as {seen}")
    late_scanner = others[2]
    late_dsts = late_scanner.distinct_dsts(3 * threshold, admitted=())
    cycle += 40
    first = None
    crossing_b = None
    for index, dst in enumerate(late_dsts):
        held = slots_b.way_of(late_scanner)
        if index % (benign_every // 2) == benign_every // 4 and (held is None or slots_b.count(held) > 1):
            holder = others[index // (benign_every // 2) % 2]
            cycle, _ = play(slots_b, hdrs, cycle, others, [(others.index(holder), 1)])
        if first is None and late_scanner.admitted(dst):
            b.check(not slots_b.established(0) and not slots_b.established(1), "benign holder established")
            first = cycle
        reason = hdrs.send(slots_b, cycle, late_scanner, dst)
        cycle += 2
        if reason == RSN_CROSSING:
            crossing_b = cycle - 2
            break
    b.check(crossing_b is not None, "late scanner does not cross")
    # a refusal of the first admitted miss leaves the claim that admits the next header
    reasons = hdrs.of(late_scanner, last=crossing_b)
    cycles = [at for at, _ in reasons]
    taken = next(at for at, reason in reasons if reason == RSN_COUNTED)
    b.check(taken in cycles[cycles.index(first):cycles.index(first) + 2]
            and all((reason == RSN_COUNTED) == (at >= taken) for at, reason in reasons),
            "late scanner not tracked from its first admitted destination or the next header on")
    hdrs.send(slots_b, cycle, late_scanner, late_dsts[0])
    second, at = read_slots(b, slots_b, others, cycle + 30)
    b.reads(["CNT_INSERT", "CNT_DROP", "BL_OCCUPANCY"], at)
    hdrs.stimulus(b)

    def check(result):
        hdrs.check(b, result)
        check_slots(b, result, early, "before the crossing")
        check_slots(b, result, late, "after the crossing")
        check_slots(b, result, second, "second set")
        fields = [record_fields(value) for value in records(result)]
        expected = []
        for src, at in ((scanner, crossing), (late_scanner, crossing_b)):
            way = sum(1 for other, _ in expected if other.bl_set() == src.bl_set())
            expected.append((src, {"kind": REC_INSERT, "cause": 0, "way": way, "set": src.bl_set(),
                                   "key": src.key(), "expiry": ms_before(result, at) + 60000}))
        b.check(fields == [entry for _, entry in expected], "insert records")
    b.checks.append(check)


def weaker_way_limit(b, thresholds=(12, 14), cycles_per_ms=400):
    b.note("admitted misses into two held clear ways, one case per window: the way chosen by establishment,"
           " activity, the newest flag between two inactive ways and ones-count, refusals while it is active,"
           " each lowering its activity to 0 when it is not established beside an established way and by one"
           " otherwise, a take of a free way leaving the other way at 1 with the new slot level with it, and"
           " the established level of a third of the threshold at 12 and at 14")
    b.time(0, TIME_BASE_NS, 1_000_000 // cycles_per_ms)
    b.ready(0, 1, 1)
    b.configure(threshold=thresholds[0], window_ms=1, mode=mode_word(action=2))
    b.keep_items = True
    # threshold, steps of holders 0 and 1 and newcomers 2 and 3 (see play), and the outcome of every miss
    first = [(0, 1), (1, 1)]
    misses = [(2, 1)] * 6
    cases = [
        (0, first + [(1, 2), (0, 5)] + misses[:2], "T0T1RT1"),
        (0, first + [(1, 2), (0, 5), (2, 1), (1, 0)] + misses[:1], "T0T1RT1"),
        (0, first + [(1, 1), (0, 5), (2, 1), (1, 1)] + misses[:2], "T0T1RRT1"),
        (0, first + [(0, 6), (1, 4), (2, 1), (1, 1)] + misses[:4], "T0T1RRRRT1"),
        (0, first + [(0, 5), (2, 1), (2, 4), (0, 1), (3, 1), (0, 2)] + [(3, 1)] * 3, "T0T1T1RRRT1"),
        (0, first + [(0, 5), (2, 1), (2, 2), (3, 1), (2, 1)] + [(3, 1)] * 2, "T0T1T1RRT1"),
        (0, first + [(0, 4), (1, 4)] + misses[:4], "T0T1RRRT0"),
        (0, first + [(0, 4), (1, 3)] + misses[:4], "T0T1RRRT1"),
        (0, first + [(0, 2), (1, 2)] + misses[:3], "T0T1RRT0"),
        (0, first + [(0, 2), (2, 1), (3, 1), (2, 1)], "T0T1T1T1T0"),
        (0, first + [(0, 2), (2, 1), (2, 1), (3, 1), (3, 1)], "T0T1T1RT1"),
        (0, [(0, 3), (1, 2)] + misses[:2], "T0T1RT0"),
        (0, [(0, 3), (1, 1), (2, 1), (3, 1)], "T0T1RT1"),
        (0, first + [(0, 3), (2, 1), (3, 1), (3, 2)] + misses[:2], "T0T1T1T1RT1"),
        (0, first + [(0, 2), (2, 1), (3, 1), (3, 2)] + misses[:1], "T0T1T1T1T0"),
        (1, first + [(0, 3), (2, 1), (3, 1), (3, 2)] + misses[:2], "T0T1T1T1RT1"),
        (1, first + [(0, 2), (2, 1), (3, 1), (3, 2)] + misses[:1], "T0T1T1T1T0"),
        (1, first + [(0, 5), (1, 4), (2, 1), (1, 1), (2, 1), (0, 1), (2, 1), (1, 1)] + misses[:4],
         "T0T1RRRRRRT0"),
    ]
    ends = window_starts(b, len(cases), cycles_per_ms)
    hdrs = SlotPlan(2)
    outcomes = []
    commits = []
    for index, (level, steps, expected) in enumerate(cases):
        threshold = thresholds[level]
        if index and level != cases[index - 1][0]:
            commit = b.configure(at=ends[index] - 60, threshold=threshold)
            commits.append((commit, ends[index]))
        group = one_set(b, b.source(), 3)
        slots = SetSlots(threshold)
        cycle, seen = play(slots, hdrs, ends[index] + 2, group, steps, spacing=2)
        b.check(seen == expected, f"case {index}: misses {seen}, expected {expected}")
        reads, _ = read_slots(b, slots, group, cycle + 8)
        b.check(b.rnext < ends[index + 1] - 70, f"case {index} runs past its window")
        outcomes.append(reads)
    probe = b.probe(ends[-1])
    for commit, end in commits:
        b.check([at for at in probe.trace["commit"] if commit < at < end], "threshold commit not applied")
    hdrs.stimulus(b)

    def check(result):
        b.check(all(end in result.trace["window_end"] for end in ends[:-1]), "window ends moved")
        for commit, end in commits:
            b.check([at for at in result.trace["commit"] if commit < at < end], "threshold commit moved")
        hdrs.check(b, result)
        for index, reads in enumerate(outcomes):
            check_slots(b, result, reads, f"case {index}")
        b.check(not records(result), "records")
    b.checks.append(check)


def clear_way_limit(b, low=3, threshold=12):
    b.note("a reported slot beside a clear way, where admitted misses choose the clear way, are refused while"
           " its activity is above 0, each taking it to 0 when it is not established and lowering it by one"
           " when it is, and replace it at 0")
    b.time(0, TIME_BASE_NS, 3)
    b.ready(0, 1, 1)
    b.configure(threshold=low, mode=mode_word(action=3))
    b.keep_items = True
    # reported way, ones of the clear way, a header of the clear holder after some misses, and the outcome
    # of every miss
    cases = [(1, 1, None, "T0"), (0, 1, None, "RT1"), (1, 2, None, "RT0"), (0, 3, None, "RT1"),
             (1, 5, None, "RRRT0"), (0, 4, ("new", 2), "RRRRT1"), (1, 4, ("repeat", 1), "RRRT0"),
             (0, 3, ("new", 1), "RRT1")]
    reporters, fillers = reported_group(b, len(cases))
    groups = [one_set(b, src, 2) for src in reporters]
    keys = {src.key() for group in groups for src in group} | {src.key() for src in fillers}
    b.check(len(keys) == 3 * len(cases) + 4, "keys not distinct")
    filled = full_blacklist_set(b, b.done, fillers)
    b.read("BL_OCCUPANCY", filled)

    # at the low threshold each reporter is refused, with a one-bit clear slot beside it
    hdrs = SlotPlan(3)
    tracks = [SetSlots(low, refused=[reporter]) for reporter in reporters]
    cycle = filled + 10
    for (reported_way, _, _, _), group, slots in zip(cases, groups, tracks):
        steps = [(1, 1), (0, low)] if reported_way else [(0, low), (1, 1)]
        cycle, _ = play(slots, hdrs, cycle, group, steps)
        b.check(slots.slot(group[0])["reported"] and slots.way_of(group[0]) == reported_way, "reporter not refused")
    commit = b.configure(at=cycle + 20, threshold=threshold)
    probe = b.probe(commit + 100)
    applied = [at for at in probe.trace["commit"] if at > commit]
    b.check(applied, "threshold commit not applied")
    for slots in tracks:
        slots.threshold = threshold

    # the clear slot grows, then admitted misses, each with a reported hit behind it
    cycle = applied[0] + 10
    for index, (case, group, slots) in enumerate(zip(cases, groups, tracks)):
        _, ones, event, expected = case
        cycle, _ = play(slots, hdrs, cycle, group, [(1, ones - 1)] if ones > 1 else [])
        seen = ""
        for number in range(expected.count("R") + 1):
            if event and number == event[1]:
                cycle, _ = play(slots, hdrs, cycle, group, [(1, 1 if event[0] == "new" else 0)], spacing=2)
            cycle, outcome = play(slots, hdrs, cycle, group, [(2, 1), (0, 0)])
            seen += outcome
            cycle += 1
        b.check(seen == expected, f"case {index}: misses {seen}, expected {expected}")
    reads = []
    at = cycle + 20
    for group, slots in zip(groups, tracks):
        group_reads, at = read_slots(b, slots, group, at)
        reads.append(group_reads)
    b.reads(["CNT_OVERFLOW", "CNT_INSERT", "CNT_MIRROR"], at)
    hdrs.stimulus(b)

    def check(result):
        b.check(applied[0] in result.trace["commit"], "threshold commit moved")
        hdrs.check(b, result)
        for index, group_reads in enumerate(reads):
            check_slots(b, result, group_reads, f"case {index}")
        overflows = [record_key(value) for value in records(result, REC_OVERFLOW)]
        b.check(overflows == [src.key() for src in reporters], "overflow records")
        b.check(len(records(result, REC_INSERT)) == 4 and not records(result, REC_RELEASE), "insert records")
    b.checks.append(check)


def weaker_way_forwarded(b, strong=7, threshold=14, cycles_per_ms=200):
    b.note("headers one per clock in one set, where the activity and the newest flag that decide an admitted"
           " miss come from the item 1 to 7 ahead: a new bit, a refusal, a replacement or a software sketch"
           " insert")
    b.time(0, TIME_BASE_NS, 1_000_000 // cycles_per_ms)
    b.ready(0, 1, 1)
    b.configure(threshold=threshold, window_ms=1, mode=mode_word(action=2))
    b.keep_items = True
    cases = []
    for kind in ("raise", "drain"):
        cases += [(kind, distance, fill) for distance in range(1, 8) for fill in ("repeat", "write")]
    cases += [("replace", distance, "repeat") for distance in range(1, 8)]
    cases += [("newest", distance, "repeat") for distance in range(1, 8)]
    cases += [("insert", distance, "repeat") for distance in range(1, 8)]
    cases += [("insert", 3, "write"), ("new", 1, "repeat"), ("new", 3, "repeat")]
    # outcome of the misses, with the strong source in way 0 and the weak one in way 1
    expected = {"raise": "R", "drain": "RT1", "replace": "T1T0", "newest": "T0T1", "insert": "T1", "new": "T1"}
    ends = window_starts(b, len(cases), cycles_per_ms)
    hdrs = SlotPlan(2)
    outcomes = []
    gaps = []
    for index, (kind, distance, fill) in enumerate(cases):
        group = one_set(b, b.source(), 3)
        strong_src, weak, newcomer, other = group
        slots = SetSlots(threshold)
        start = ends[index] + 2
        if kind == "raise":
            setup = [(0, 1), (1, 1), (0, strong - 1)]
        elif kind == "replace":
            setup = [(0, 1), (1, 1), (0, 1)]
        elif kind == "newest":
            setup = [(0, 1), (1, 1)]
        else:
            setup = [(0, 1), (1, 1), (1, 1), (0, strong - 1)]
        cycle, _ = play(slots, hdrs, start, group, setup)

        # headers between
        def between(cycle, count):
            steps = [(0, 1 if fill == "write" else 0)] * count
            return play(slots, hdrs, cycle, group, steps)[0]

        seen = ""
        if kind in ("raise", "drain"):
            event = [(1, 1)] if kind == "raise" else [(2, 1)]
            cycle, seen = play(slots, hdrs, cycle, group, event)
            cycle = between(cycle, distance - 1)
        elif kind == "replace":
            cycle, seen = play(slots, hdrs, cycle, group, [(2, 1)] + [(0, 0)] * (distance - 1))
            newcomer = other
        elif kind == "newest":
            cycle, seen = play(slots, hdrs, cycle, group, [(2, 1)] + [(1, 0)] * (distance - 1))
            newcomer = other
        else:
            # the insert takes the free cycle that the headers leave after its OP_CMD write
            inserted = weak if kind == "insert" else other
            dsts = slots.ways[1]["dsts"] if kind == "insert" else other.distinct_dsts(2)
            command = b.sw(OP_SK_INSERT, inserted.key(), start, bitmap=bits_of(inserted, dsts))
            while cycle <= command:
                cycle = play(slots, hdrs, cycle, group, [(0, 0)])[0]
            b.check(slots.insert(inserted, dsts) == 1, f"case {index}: inserted way")
            gaps.append(cycle)
            cycle = between(cycle + 1, distance - 1)
        cycle, last = play(slots, hdrs, cycle, [newcomer], [(0, 1)])
        seen += last
        b.check(seen == expected[kind], f"case {index} ({kind}, {distance}): misses {seen}")
        shown = {"replace": [strong_src, other], "newest": [group[2], other], "new": [other, newcomer]}
        shown = shown.get(kind, [weak, newcomer])
        reads, _ = read_slots(b, slots, shown, cycle + 10)
        b.check(b.rnext < ends[index + 1], f"case {index} runs past its window")
        outcomes.append((index, kind, reads))
    hdrs.stimulus(b)

    def check(result):
        b.check(all(end in result.trace["window_end"] for end in ends[:-1]), "window ends moved")
        b.check(all(gap in result.trace["sw"] for gap in gaps), "software op not right behind the headers")
        hdrs.check(b, result)
        for index, kind, reads in outcomes:
            check_slots(b, result, reads, f"case {index} ({kind})")
        b.check(not records(result), "records")
    b.checks.append(check)


def sw_insert_weaker_way(b, low=3, threshold=12):
    b.note("software sketch inserts take the way with fewer ones (way 0 on a tie) whatever its activity or"
           " reported flag, write an activity of 0 and a clear newest flag and leave the other way alone, as"
           " the next admitted miss shows")
    b.time(0, TIME_BASE_NS, 3)
    b.ready(0, 1, 1)
    b.configure(threshold=low, mode=mode_word(action=2))
    b.keep_items = True
    # steps of holders 0 and 1 and newcomers 2 and 4 (see play) with the misses among them, the source
    # inserted (3 is new), its number of bits (None keeps its bitmap), the way written, and the misses
    # of source 4 after the insert
    cases = [
        ([(0, 1), (1, 1), (1, 4), (2, 1), (2, 3)], "T0T1T0", 3, 3, 0, "T0"),
        ([(0, 1), (1, 1), (1, 3), (2, 1), (2, 3)], "T0T1T0", 3, 3, 0, "T0"),
        ([(0, 1), (1, 1), (1, 2), (0, 5), (4, 1)], "T0T1R", 1, None, 1, "T1"),
        ([(0, 1), (1, 1), (1, 3), (0, 2)], "T0T1", 0, 6, 0, "T0"),
        ([(0, 1), (1, 1), (1, 5)], "T0T1", 3, 2, 0, "T0"),
        ([(0, 1), (1, 1), (1, 2)], "T0T1", 3, 5, 0, "RT1"),
        ([(0, 1), (1, 1)], "T0T1", 3, 1, 0, "T0"),
        ([(0, 1), (1, 1), (2, 1)], "T0T1T0", 2, None, 0, "T0"),
    ]
    (reporter,), fillers = reported_group(b, 1)
    used = {reporter.sketch_set()}
    groups = []
    for _ in cases:
        group = one_set(b, b.find(lambda s: s.sketch_set() not in used), 4)
        used.add(group[0].sketch_set())
        groups.append(group)
    # the reporter is source 1 of the last set
    group = one_set(b, reporter, 4)
    groups.append(group[1:2] + group[:1] + group[2:])
    keys = {src.key() for group in groups for src in group} | {src.key() for src in fillers}
    b.check(len(keys) == 5 * len(groups) + 4, "keys not distinct")
    b.check(all(src.bl_set() != reporter.bl_set() for group in groups for src in group[2:]),
            "newcomer in the full blacklist set")
    filled = full_blacklist_set(b, b.done, fillers)
    b.read("BL_OCCUPANCY", filled)

    # the reporter is refused at the low threshold in way 1 beside a one-bit clear slot
    hdrs = SlotPlan(2)
    tracks = [SetSlots(low, refused=[reporter]) for _ in groups]
    cycle, _ = play(tracks[-1], hdrs, filled + 10, groups[-1], [(0, 1), (1, low)])
    b.check(tracks[-1].slot(reporter)["reported"] and tracks[-1].way_of(reporter) == 1, "reporter not refused")
    commit = b.configure(at=cycle + 20, threshold=threshold)
    probe = b.probe(commit + 100)
    applied = [at for at in probe.trace["commit"] if at > commit]
    b.check(applied, "threshold commit not applied")
    for slots in tracks:
        slots.threshold = threshold

    # the holders count, the insert, sketch reads, then admitted misses of source 4
    cycle = applied[0] + 10
    outcomes = []
    for index, (group, case, slots) in enumerate(zip(groups, cases, tracks)):
        steps, before, target, bits, way, after = case
        cycle, seen = play(slots, hdrs, cycle, group, steps)
        b.check(seen == before, f"case {index}: misses {seen} before the insert, expected {before}")
        inserted = group[target]
        dsts = slots.ways[slots.way_of(inserted)]["dsts"] if bits is None else inserted.distinct_dsts(bits)
        b.sw(OP_SK_INSERT, inserted.key(), cycle + 10, bitmap=bits_of(inserted, dsts))
        b.check(slots.insert(inserted, dsts) == way, f"case {index}: inserted way")
        status = b.read("OP_STATUS", b.wnext + 20)
        reads, at = read_slots(b, slots, group, b.rnext + 4)
        cycle, seen = play(slots, hdrs, at + 6, group, [(4, 1)] * (after.count("R") + 1), spacing=2)
        b.check(seen == after, f"case {index}: misses {seen} after the insert, expected {after}")
        late, at = read_slots(b, slots, group, cycle + 10)
        cycle = at + 6
        outcomes.append((index, way, status, reads + late))

    # reported way replaced by an insert one bit short of the threshold
    slots = tracks[-1]
    group = groups[-1]
    cycle, _ = play(slots, hdrs, cycle, group, [(0, 5)])
    crosser = group[3]
    dsts = crosser.distinct_dsts(threshold - 1)
    b.sw(OP_SK_INSERT, crosser.key(), cycle + 10, bitmap=bits_of(crosser, dsts))
    b.check(slots.insert(crosser, dsts) == 1, "reported way not replaced")
    status = b.read("OP_STATUS", b.wnext + 20)
    reads, at = read_slots(b, slots, group[:4], b.rnext + 4)
    b.check(hdrs.send(slots, at + 6, crosser, slots.fresh_dst(crosser)) == RSN_CROSSING, "no crossing")
    outcomes.append((len(cases), 1, status, reads))
    b.reads(["CNT_INSERT", "CNT_OVERFLOW", "BL_OCCUPANCY"], at + 30)
    hdrs.stimulus(b)

    def check(result):
        b.check(applied[0] in result.trace["commit"], "threshold commit moved")
        hdrs.check(b, result)
        for index, way, status, reads in outcomes:
            value = read_value(result, status)
            b.check(value & 3 == 2 and op_result(value) == RES_OK and value >> 8 & 3 == way,
                    f"case {index}: insert result")
            check_slots(b, result, reads, f"case {index}")
        inserts = [record_fields(value) for value in records(result, REC_INSERT)]
        b.check([(field["cause"], field["key"]) for field in inserts[4:]] == [(0, crosser.key())],
                "crossing inserts")
        overflows = [record_key(value) for value in records(result, REC_OVERFLOW)]
        b.check(overflows == [reporter.key()], "overflow records")
    b.checks.append(check)


def late_scanner_locked_set(b, threshold=46, ones=(8, 6), destinations=128, passing=3, gap_ms=30,
                            cycles_per_ms=100):
    b.note("two benign sources count early in a window and stop, and a scanner of their set that starts later"
           " in the window takes a way through the claim of its first admitted destination, keeps it among"
           " passing sources, crosses and is blocked")
    b.time(0, TIME_BASE_NS, 1_000_000 // cycles_per_ms)
    b.ready(0, 1, 1)
    b.configure(threshold=threshold, mode=mode_word(action=2))
    b.keep_items = True
    group = one_set(b, b.source(), 2 + passing)
    first, second, scanner, passers = group[0], group[1], group[2], group[3:]
    slots = SetSlots(threshold)
    hdrs = SlotPlan(2)
    cycle, seen = play(slots, hdrs, b.done + 10, group, [(0, 1), (1, 1), (0, ones[0] - 1), (1, ones[1] - 1)])
    b.check(seen == "T0T1" and not slots.established(0) and not slots.established(1), "benign sources")
    early, at = read_slots(b, slots, [first, second, scanner], cycle + 10)

    # the scanner's first admitted miss and its next two headers, which its claim admits, are refused and
    # spend the activity of 3 of the slot of 6 ones, so its fourth header from there replaces that slot.
    # passing sources wait for the scanner's fourth bit, because until then the stopped source beside it,
    # left at an activity of 2 by the replacement, is at least as active
    scanner_dsts = scanner.distinct_dsts(destinations, admitted=())
    cycle = at + gap_ms * cycles_per_ms
    started = cycle
    admitted_index = None
    taken = None
    turn = 0
    for index, dst in enumerate(scanner_dsts):
        if admitted_index is None and scanner.admitted(dst):
            admitted_index = index
            b.check(slots.way_of(scanner) is None and not slots.established(0) and not slots.established(1),
                    "holders before the scanner's first admitted destination")
        hdrs.send(slots, cycle, scanner, dst)
        if taken is None and slots.way_of(scanner) is not None:
            taken = cycle
            taken_index = index
            b.check(index == admitted_index + 3 and slots.way_of(scanner) == 1 and slots.way_of(second) is None,
                    "way taken by the scanner")
        if taken is not None and index >= taken_index + 3 and index % 3 == 2:
            src = passing_miss(slots, passers, turn)
            turn += 1
            play(slots, hdrs, cycle + 1, group, [(group.index(src), 1)])
        cycle += 2
    scanner_hdrs = hdrs.of(scanner, first=started)
    crossings = [at for at, reason in scanner_hdrs if reason == RSN_CROSSING]
    b.check(len(crossings) == 1, "scanner does not cross once")
    crossing = crossings[0]
    b.check(all(reason == RSN_UNTRACKED for at, reason in scanner_hdrs if at < taken)
            and all(reason == RSN_COUNTED for at, reason in scanner_hdrs if taken <= at < crossing)
            and all(reason == RSN_LISTED for at, reason in scanner_hdrs if at > crossing), "scanner verdicts")
    b.check(slots.way_of(first) is None and slots.way_of(second) is None, "benign sources kept their ways")
    late, at = read_slots(b, slots, [first, second, scanner] + passers, cycle + 20)
    b.reads(["CNT_INSERT", "CNT_DROP", "BL_OCCUPANCY"], at)
    hdrs.stimulus(b)
    b.note(f"the scanner takes a way in cycle {taken} and crosses in cycle {crossing}")

    def check(result):
        b.check(not [end for end in result.trace["window_end"] if end > b.done], "window end during the test")
        hdrs.check(b, result)
        check_slots(b, result, early, "early in the window")
        check_slots(b, result, late, "after the scanner")
        fields = [record_fields(value) for value in records(result)]
        b.check(len(fields) == 1, "records other than the scanner's insert")
        insert = fields[0]
        b.check(insert["kind"] == REC_INSERT and insert["cause"] == 0 and insert["key"] == scanner.key()
                and insert["set"] == scanner.bl_set() and insert["way"] == 0
                and insert["expiry"] == ms_before(result, crossing) + 60000, "insert record")
    b.checks.append(check)


def scanner_verdicts(b, result, cycles, threshold, starts, label):
    """Checks that the headers of a scanner (cycles, each of a new bit) are untracked up to one of the indexes
    in starts, counted from there up to the threshold-th counted header, which crosses, and listed after.
    Returns the index of the first counted header."""
    reasons = [reason_of(verdict_at(result, at)) for at in cycles]
    first = next((index for index, reason in enumerate(reasons) if reason != RSN_UNTRACKED), None)
    b.check(first in starts, f"{label}: scanner counted first at header {first}, expected at one of {starts}")
    b.check(first + threshold <= len(cycles), f"{label}: too few headers to cross after header {first}")
    expected = [RSN_UNTRACKED] * first + [RSN_COUNTED] * (threshold - 1) + [RSN_CROSSING]
    expected += [RSN_LISTED] * (len(cycles) - len(expected))
    for index, (at, reason, want) in enumerate(zip(cycles, reasons, expected)):
        action = verdict_at(result, at) & 3
        b.check(reason == want and (action != 0) == (want in BLOCKING),
                f"{label}: scanner header {index} in cycle {at} has reason {reason} and action {action},"
                f" expected reason {want}")
    return first


def scanner_slot(b, result, reads, scanner, dsts, label):
    """Checks the sketch read of the scanner among reads against the bits of dsts (None: no slot)."""
    cycles = next(cycles for src, cycles, _ in reads if src is scanner)
    found = slot_found(result, cycles)
    if dsts is None:
        b.check(found is None, f"{label}: scanner still holds a slot ({found})")
        return
    b.check(found is not None, f"{label}: scanner holds no slot")
    bits = bits_of(scanner, dsts)
    b.check(found["bitmap"] == bits and found["count"] == bits.bit_count() and not found["reported"],
            f"{label}: scanner slot {found}, expected bitmap {bits:x}")


def new_slot_returning_source(b, returning="displaced", threshold=46, extra=4, cycles_per_ms=100):
    b.note("a scanner takes the way of a one-bit benign source beside a benign source of 4 ones, a benign"
           " source that has lost its way returns to its own admitted destination, and the scanner keeps"
           " its slot, counts every header and is blocked")
    b.time(0, TIME_BASE_NS, 1_000_000 // cycles_per_ms)
    b.ready(0, 1, 1)
    b.configure(threshold=threshold, mode=mode_word(action=2))
    b.keep_items = True
    group = one_set(b, b.source(), 4)
    earlier, benign, middle, holder, scanner = group
    slots = SetSlots(threshold)
    hdrs = SlotPlan(2)

    # way 0 passes from the earlier source to the holder, each replacement lowering the benign activity
    cycle, seen = play(slots, hdrs, b.done + 10, group, [(0, 1)])
    earlier_dst = slots.repeat_dst(earlier)
    cycle, more = play(slots, hdrs, cycle, group, [(1, 1), (1, 3), (2, 1), (3, 1)])
    seen += more
    holder_dst = slots.repeat_dst(holder)
    b.check(seen == "T0T1T0T0" and slots.way_of(holder) == 0 and slots.count(0) == 1 and slots.activity(0) == 0
            and slots.count(1) == 4 and slots.activity(1) == 1, f"set up as {seen}")
    early, at = read_slots(b, slots, group, cycle + 10)

    # scanner's first admitted miss, the return, and the scanner's next headers
    dsts = scanner.distinct_dsts(threshold + extra, admitted=(0,), refused=(1, 2))
    before = 1 if returning == "displaced" else 2
    returner, returner_dst = (holder, holder_dst) if returning == "displaced" else (earlier, earlier_dst)
    cycle = at + 20
    sent = []
    for dst in dsts[:before]:
        hdrs.send(slots, cycle, scanner, dst)
        sent.append(cycle)
        cycle += 2
    hdrs.send(slots, cycle, returner, returner_dst)
    returned, at = read_slots(b, slots, group, cycle + 10)
    cycle = at + 20
    for dst in dsts[before:]:
        hdrs.send(slots, cycle, scanner, dst)
        sent.append(cycle)
        cycle += 2
    late, at = read_slots(b, slots, group, cycle + 20)
    b.reads(["CNT_INSERT", "CNT_DROP", "BL_OCCUPANCY"], at)
    hdrs.stimulus(b)

    def check(result):
        b.check(not [end for end in result.trace["window_end"] if end > b.done], "window end during the test")
        scanner_verdicts(b, result, sent, threshold, (0,), "scanner")
        scanner_slot(b, result, returned, scanner, dsts[:before], "after the return")
        found = {src.key(): slot_found(result, cycles) for src, cycles, _ in returned}
        b.check(found[returner.key()] is not None and found[returner.key()]["way"] == 1
                and found[benign.key()] is None, "after the return: returning source not in the benign way")
        scanner_slot(b, result, late, scanner, None, "after the crossing")
        fields = [record_fields(value) for value in records(result)]
        b.check([(field["kind"], field["key"]) for field in fields] == [(REC_INSERT, scanner.key())],
                "records other than the scanner's insert")
        hdrs.check(b, result)
        check_slots(b, result, early, "before the scanner")
        check_slots(b, result, returned, "after the return")
        check_slots(b, result, late, "after the crossing")
    b.checks.append(check)


def stale_activity_refusal(b, threshold=46, ones=(9, 16), destinations=60, admitted=(0, 8, 16), gap_ms=30,
                           revisit_ms=3, cycles_per_ms=100):
    b.note("a benign source of 9 ones that set its bits early in a window and since then only revisits"
           " them, beside an established benign source, gives way to a late scanner of sparse admitted"
           " destinations at the first header that the claim of its first admitted miss admits, and the"
           " scanner is blocked")
    b.time(0, TIME_BASE_NS, 1_000_000 // cycles_per_ms)
    b.ready(0, 1, 1)
    b.configure(threshold=threshold, mode=mode_word(action=2))
    b.keep_items = True
    group = one_set(b, b.source(), 2)
    stale, established, scanner = group
    slots = SetSlots(threshold)
    hdrs = SlotPlan(2)
    cycle, seen = play(slots, hdrs, b.done + 10, group, [(0, 1), (1, 1), (0, ones[0] - 1), (1, ones[1] - 1)])
    b.check(seen == "T0T1" and slots.slot(stale)["count"] == ones[0] and slots.slot(established)["count"] == ones[1]
            and slots.established(1), "benign sources")
    early, at = read_slots(b, slots, group, cycle + 10)

    # revisits of set bits only, and none of an admitted destination, which could contest the set later
    revisits = [[dst for dst in slots.ways[way]["dsts"] if not src.admitted(dst)]
                for way, src in ((0, stale), (1, established))]
    b.check(all(revisits), "no destination of a benign source to revisit")
    cycle = at + 20
    turn = 0
    while cycle < at + gap_ms * cycles_per_ms:
        hdrs.send(slots, cycle, stale, revisits[0][turn % len(revisits[0])])
        hdrs.send(slots, cycle + 1, established, revisits[1][turn % len(revisits[1])])
        turn += 1
        cycle += revisit_ms * cycles_per_ms

    # scanner among revisits, with a pause for sketch reads after its second admitted destination
    dsts = scanner.distinct_dsts(destinations, admitted=admitted,
                                 refused=[index for index in range(destinations) if index not in admitted])
    pause = admitted[1] + 2
    sent = []
    for index, dst in enumerate(dsts):
        hdrs.send(slots, cycle, scanner, dst)
        sent.append(cycle)
        cycle += 2
        if index % 3 == 2:
            src = group[turn % 2]
            hdrs.send(slots, cycle, src, revisits[turn % 2][turn // 2 % len(revisits[turn % 2])])
            turn += 1
            cycle += 2
        if index == pause:
            middle, at = read_slots(b, slots, group, cycle + 10)
            cycle = at + 20
    late, at = read_slots(b, slots, group, cycle + 20)
    b.reads(["CNT_INSERT", "CNT_DROP", "BL_OCCUPANCY"], at)
    hdrs.stimulus(b)

    def check(result):
        b.check(not [end for end in result.trace["window_end"] if end > b.done], "window end during the test")
        # the refused first admitted miss takes the stale activity of 3 to 0, so the next header replaces it
        first = scanner_verdicts(b, result, sent, threshold, (admitted[0] + 1,), "scanner")
        scanner_slot(b, result, middle, scanner, dsts[first:pause + 1], "after the second admitted miss")
        found = {src.key(): slot_found(result, cycles) for src, cycles, _ in middle}
        b.check(found[stale.key()] is None, "after the second admitted miss: the stale source keeps its way")
        b.check(found[established.key()] is not None,
                "after the second admitted miss: the established source lost its way")
        scanner_slot(b, result, late, scanner, None, "after the crossing")
        fields = [record_fields(value) for value in records(result)]
        b.check([(field["kind"], field["key"]) for field in fields] == [(REC_INSERT, scanner.key())],
                "records other than the scanner's insert")
        hdrs.check(b, result)
        check_slots(b, result, early, "early in the window")
        check_slots(b, result, middle, "after the second admitted miss")
        check_slots(b, result, late, "after the crossing")
    b.checks.append(check)


def scanner_blocked(b, result, cycles, scanner, label, action=2):
    """Checks that the headers of a scanner (cycles) are untracked or counted up to exactly one crossing,
    listed from there to the last, and that the crossing made one insert record of its key. Returns the
    cycle of the crossing."""
    reasons = [reason_of(verdict_at(result, at)) for at in cycles]
    crossings = [index for index, reason in enumerate(reasons) if reason == RSN_CROSSING]
    b.check(len(crossings) == 1, f"{label}: scanner crosses {len(crossings)} times in {len(cycles)} headers,"
            f" expected once, and its last header has reason {reasons[-1]}")
    crossing = crossings[0]
    for index, (at, reason) in enumerate(zip(cycles, reasons)):
        if index < crossing:
            allowed, want = (RSN_UNTRACKED, RSN_COUNTED), 0
        else:
            allowed, want = (RSN_CROSSING,) if index == crossing else (RSN_LISTED,), action
        b.check(reason in allowed and verdict_at(result, at) & 3 == want,
                f"{label}: scanner header {index} in cycle {at} has reason {reason} and action"
                f" {verdict_at(result, at) & 3}, expected one of {allowed} and action {want}")
    at = cycles[crossing]
    inserts = [fields for fields in map(record_fields, records(result)) if fields["key"] == scanner.key()]
    b.check(len(inserts) == 1 and inserts[0]["kind"] == REC_INSERT and inserts[0]["cause"] == 0
            and inserts[0]["set"] == scanner.bl_set() and inserts[0]["expiry"] == ms_before(result, at) + 60000,
            f"{label}: records of the scanner's key {inserts}, expected one insert record")
    return at


def free_way_keeps_counting_scanner(b, threshold=46, destinations=122, admitted=(11, 84), counted=6,
                                    cycles_per_ms=100):
    b.note("a scanner takes the free way 0 at its first admitted miss and sets six more bits, two benign"
           " sources of its set then take the free way 1 and make an admitted miss, and the scanner, whose"
           " later destinations are not admitted until its 85th, is blocked")
    b.time(0, TIME_BASE_NS, 1_000_000 // cycles_per_ms)
    b.ready(0, 1, 1)
    b.configure(threshold=threshold, mode=mode_word(action=2))
    b.keep_items = True
    group = one_set(b, b.source(), 2)
    scanner, first, second = group
    slots = SetSlots(threshold)
    hdrs = SlotPlan(2)

    # the scanner's first admitted miss and its next bits
    counting = range(admitted[0] + 1, admitted[0] + 1 + counted)
    dsts = scanner.distinct_dsts(destinations, admitted=admitted,
                                 refused=[index for index in range(admitted[1])
                                          if index != admitted[0] and index not in counting])
    cycle = b.done + 10
    sent = []
    for dst in dsts[:counting.stop]:
        hdrs.send(slots, cycle, scanner, dst)
        sent.append(cycle)
        cycle += 2
    b.check(slots.way_of(scanner) == 0 and slots.count(0) == counted + 1 and slots.activity(0) == 3
            and slots.ways[0]["newest"] and slots.ways[1] is None, "scanner slot before the benign sources")
    early, at = read_slots(b, slots, group, cycle + 10)

    # benign misses into the free way and then into the full set
    cycle, seen = play(slots, hdrs, at + 20, group, [(1, 1)])
    b.check(seen == "T1" and slots.way_of(scanner) == 0, f"first benign source took {seen}")
    cycle, _ = play(slots, hdrs, cycle + 2, group, [(2, 1)])
    middle, at = read_slots(b, slots, group, cycle + 10)

    cycle = at + 20
    for dst in dsts[counting.stop:]:
        hdrs.send(slots, cycle, scanner, dst)
        sent.append(cycle)
        cycle += 2
    late, at = read_slots(b, slots, group, cycle + 20)
    b.reads(["CNT_INSERT", "CNT_DROP", "BL_OCCUPANCY"], at)
    hdrs.stimulus(b)

    def check(result):
        b.check(not [end for end in result.trace["window_end"] if end > b.done], "window end during the test")
        scanner_blocked(b, result, sent, scanner, "scanner")
        b.check(all(record_key(value) == scanner.key() for value in records(result)),
                "records of other sources")
        hdrs.check(b, result)
        check_slots(b, result, early, "before the benign sources")
        check_slots(b, result, middle, "after the benign sources")
        check_slots(b, result, late, "after the scanner")
    b.checks.append(check)


def refusal_keeps_refused_scanner(b, threshold=46, destinations=120, admitted=(36, 79), ones=(28, 3),
                                  benign_ones=3, cycles_per_ms=100):
    b.note("a scanner's first admitted miss meets an active benign way of 3 ones beside an established"
           " scanner of 31 ones, the established scanner crosses and frees its way while the first one sends"
           " destinations that are not admitted until its 80th, and both scanners are blocked")
    b.time(0, TIME_BASE_NS, 1_000_000 // cycles_per_ms)
    b.ready(0, 1, 1)
    b.configure(threshold=threshold, mode=mode_word(action=2))
    b.keep_items = True
    group = one_set(b, b.source(), 2)
    established, benign, scanner = group
    slots = SetSlots(threshold)
    hdrs = SlotPlan(2)

    # established scanner beside a newer benign source
    steps = [(0, 1), (0, ones[0] - 1), (1, 1), (0, ones[1]), (1, benign_ones - 1)]
    cycle, seen = play(slots, hdrs, b.done + 10, group, steps)
    b.check(seen == "T0T1" and slots.count(0) == sum(ones) and slots.activity(0) == 3 and slots.established(0)
            and slots.count(1) == benign_ones and slots.activity(1) == min(SetSlots.ACTIVITY_MAX, benign_ones)
            and not slots.established(1) and slots.ways[1]["newest"], "set before the scanner")
    early, at = read_slots(b, slots, group, cycle + 10)

    # the scanner's first admitted miss
    dsts = scanner.distinct_dsts(destinations, admitted=admitted,
                                 refused=[index for index in range(admitted[1]) if index != admitted[0]])
    cycle = at + 20
    sent = []
    for dst in dsts[:admitted[0] + 1]:
        hdrs.send(slots, cycle, scanner, dst)
        sent.append(cycle)
        cycle += 2
    refused, at = read_slots(b, slots, group, cycle + 10)

    # the established scanner crosses among destinations of the scanner that are not admitted
    cycle = at + 20
    for index, dst in enumerate(dsts[admitted[0] + 1:admitted[1]]):
        hdrs.send(slots, cycle, scanner, dst)
        sent.append(cycle)
        cycle += 2
        if index % 2 == 0 and slots.way_of(established) is not None:
            cycle, _ = play(slots, hdrs, cycle, group, [(0, 1)])
            cycle += 1
    b.check(established.key() in slots.listed, "established scanner not listed before the second admitted miss")
    crossed, at = read_slots(b, slots, group, cycle + 10)

    cycle = at + 20
    for dst in dsts[admitted[1]:]:
        hdrs.send(slots, cycle, scanner, dst)
        sent.append(cycle)
        cycle += 2
    late, at = read_slots(b, slots, group, cycle + 20)
    b.reads(["CNT_INSERT", "CNT_DROP", "BL_OCCUPANCY"], at)
    hdrs.stimulus(b)
    established_cycles = [at for at, _ in hdrs.of(established)]

    def check(result):
        b.check(not [end for end in result.trace["window_end"] if end > b.done], "window end during the test")
        scanner_blocked(b, result, sent, scanner, "scanner")
        scanner_blocked(b, result, established_cycles, established, "established scanner")
        b.check(all(record_key(value) in (scanner.key(), established.key()) for value in records(result)),
                "records of other sources")
        hdrs.check(b, result)
        check_slots(b, result, early, "before the scanner")
        check_slots(b, result, refused, "after the first admitted miss")
        check_slots(b, result, crossed, "after the established scanner's crossing")
        check_slots(b, result, late, "after the scanner")
    b.checks.append(check)


GENERATORS = {
    "stream": stream,
    "rollover": rollover,
    "crossing_rollover": crossing_rollover,
    "behind_crossing": behind_crossing,
    "full_set": full_set,
    "twice_in_flight": twice_in_flight,
    "two_scanners": two_scanners,
    "bit_already_set": bit_already_set,
    "commit_atomic": commit_atomic,
    "wsalt_boundary": wsalt_boundary,
    "bsalt_race": bsalt_race,
    "bsalt_store": bsalt_store,
    "sw_interleave": sw_interleave,
    "release": release,
    "expire_4096": expire_4096,
    "time_wrap": time_wrap,
    "starve_formal": starve_formal,
    "event_loss": event_loss,
    "verdict_backpressure": verdict_backpressure,
    "reset_mid": reset_mid,
    "regmap": regmap,
    "random_mixed": random_mixed,
    "release_random": release_random,
    "refresh_expired": refresh_expired,
    "release_commit": release_commit,
    "release_busy": release_busy,
    "counter_reads": counter_reads,
    "latency_trace": latency_trace,
    "accuracy_trace": accuracy_trace,
    "sequential_sweep": sequential_sweep,
    "reported_retry": reported_retry,
    "maint_room": maint_room,
    "collector_stall_sweep": collector_stall_sweep,
    "expiry_edge": expiry_edge,
    "rapid_field_commits": rapid_field_commits,
    "mode_change_mid_scan": mode_change_mid_scan,
    "mode_change_listed": mode_change_listed,
    "sw_delete_in_flight": sw_delete_in_flight,
    "reset_first_cycle": reset_first_cycle,
    "port_admission": port_admission,
    "sweep_admission": sweep_admission,
    "refused_across_windows": refused_across_windows,
    "reported_slot_retired": reported_slot_retired,
    "sweep_unaligned": sweep_unaligned,
    "refused_other_protocol": refused_other_protocol,
    "two_reported_one_set": two_reported_one_set,
    "weaker_way_scanner": weaker_way_scanner,
    "weaker_way_limit": weaker_way_limit,
    "clear_way_limit": clear_way_limit,
    "weaker_way_forwarded": weaker_way_forwarded,
    "sw_insert_weaker_way": sw_insert_weaker_way,
    "late_scanner_locked_set": late_scanner_locked_set,
    "new_slot_returning_source": new_slot_returning_source,
    "stale_activity_refusal": stale_activity_refusal,
    "free_way_keeps_counting_scanner": free_way_keeps_counting_scanner,
    "refusal_keeps_refused_scanner": refusal_keeps_refused_scanner,
}


def build(case, hasher):
    name = case["name"]
    builder = Builder(name, case.get("profile", "full"), hasher, case.get("seed", 1))
    if case.get("description"):
        builder.note(case["description"])
    GENERATORS[case["generator"]](builder, **case.get("params", {}))
    model = builder.model()
    result = model.run(builder.stim.sorted_lines())
    for check in builder.checks:
        check(result)
    lines = builder.stim.sorted_lines() + [("END", result.end)]
    return builder, lines, result
