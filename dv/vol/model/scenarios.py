import random

from vol_params import (
    PROFILES, M32, RSN_NOT_LISTED, RSN_CONFORM, RSN_EXCEED, RSN_DETECTED, RSN_REFUSED, REC_INSERT, REC_RELEASE,
    REC_OVERFLOW, CAUSE_REL_EXPIRY, CAUSE_REL_REUSE, CAUSE_REL_REPLACE, CAUSE_REL_DELETE, OP_POL_INSERT,
    OP_POL_DELETE, OP_POL_READ, OP_CMS_READ, RES_OK, RES_NOT_FOUND, RES_UPDATED, RES_FULL, ID_VALUE,
    MODE_RESET, WINDOW_MS_RESET, HOLD_MS_RESET, SCAN_INTERVAL_RESET, RATE_RESET, TOLERANCE_RESET,
    ACTION_RESET, register_map, profile_reg,
)
from vol_model import CycleModel
from vol_stim import ScenarioBuilder, Stim, make_desc

TIME_BASE_NS = 0x0000_1234_5678_0000
CHECK_REGISTERS = ("CNT_HEADERS", "CNT_CONFORM", "CNT_EXCEED", "CNT_INSERT", "CNT_RELEASE", "CNT_REFUSE",
                   "CNT_EVT_LOSS", "POL_OCCUPANCY", "STATUS", "STICKY")


class ScenarioError(Exception):
    pass


def mode_word(direction=0, metric=0, v4_len=32, v6_len=64):
    return direction | metric << 1 | v4_len << 8 | v6_len << 16


def rate_word(mant, exp):
    return exp << 16 | mant


def ns_per_byte(mant, exp):
    return mant * (1 << exp) / 65536


class Prefix:
    """A source or destination prefix and the hosts inside it."""

    def __init__(self, builder, addr, ipv4, length):
        self.builder = builder
        self.addr = addr
        self.ipv4 = ipv4
        self.length = length

    def host(self):
        width = 32 if self.ipv4 else 128
        host_bits = width - self.length
        low = self.builder.rng.getrandbits(host_bits) if host_bits else 0
        return (self.addr & ~((1 << host_bits) - 1)) | low

    def desc(self, frame_len=64, direction=0, other=None):
        b = self.builder
        other = b.random_addr(self.ipv4) if other is None else other
        src, dst = (other, self.host()) if direction else (self.host(), other)
        return make_desc(src, dst, self.ipv4, frame_len=frame_len, dst_port=b.rng.randrange(65536),
                         protocol=b.rng.choice((6, 17, 1)), src_port=b.rng.randrange(65536),
                         junk=b.rng.getrandbits(136))

    def key(self, direction=0, v4_len=32, v6_len=64):
        return self.builder.hasher.key(self.desc(direction=direction), direction, v4_len, v6_len)

    def rows(self, wsalt=0, **mode):
        return self.builder.hasher.row_indexes(self.key(**mode), wsalt)

    def pol_set(self, psalt=0, **mode):
        return self.builder.hasher.pol_set(self.key(**mode), psalt)


class Builder(ScenarioBuilder):
    def __init__(self, name, profile, hasher, seed=1):
        self.name = name
        self.profile = profile
        self.prof = PROFILES[profile]
        self.regs = register_map(self.prof)
        self.hasher = hasher
        self.rng = random.Random(seed)
        super().__init__(Stim(profile))
        self.done = self.prof.init_done_cycle
        self.checks = []

    # stimulus


    def address(self, reg):
        return self.regs[reg] if isinstance(reg, str) else reg


    def set_profile(self, index, at=0, rate=None, tolerance=None, action=None):
        if rate is not None:
            self.write(profile_reg("RATE", index), rate_word(*rate), at)
        if tolerance is not None:
            self.write(profile_reg("TOLERANCE", index), tolerance, at)
        if action is not None:
            self.write(profile_reg("ACTION", index), action, at)

    def configure(self, at=0, profiles=None, commit=True, **shadow):
        for reg, value in shadow.items():
            self.write(reg.upper(), value, at)
        for index, fields in (profiles or {}).items():
            self.set_profile(index, at, **fields)
        return self.write("CTRL", 1, at) if commit else self.wnext

    def sw(self, op, key, at=0, arg=None, profile=0, static=False):
        self.write("OP_KEY0", key & M32, at)
        self.write("OP_KEY1", (key >> 32) & M32, at)
        self.write("OP_KEY2", key >> 64, at)
        if arg is not None:
            self.write("OP_ARG", arg, at)
        return self.write("OP_CMD", op | profile << 4 | int(static) << 8, at)

    def sw_results(self, at=0, counts=False):
        regs = ["OP_STATUS", "OP_RES_EXPIRY", "OP_RES_TAT0", "OP_RES_TAT1", "OP_RES_TAT2"]
        if counts:
            regs += ["OP_RES_COUNT0", "OP_RES_COUNT1", "OP_RES_COUNT2", "OP_RES_COUNT3", "OP_RES_ESTIMATE"]
        return self.reads(regs, at)

    def counters(self, at=0):
        return self.reads(CHECK_REGISTERS, at)

    # prefixes

    def random_addr(self, ipv4):
        if ipv4:
            return self.rng.getrandbits(32)
        return (0x2001 << 112) | self.rng.getrandbits(112)

    def prefix(self, ipv4=True, length=None):
        if length is None:
            length = 32 if ipv4 else 64
        return Prefix(self, self.random_addr(ipv4), ipv4, length)

    def find(self, condition, ipv4=True, length=None, limit=2_000_000):
        for _ in range(limit):
            candidate = self.prefix(ipv4, length)
            if condition(candidate):
                return candidate
        raise ScenarioError("no prefix meets the search condition")

    # model runs

    def model(self):
        return CycleModel(self.prof, self.hasher)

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


def action_of(verdict):
    return verdict & 3


def records(result, kind=None):
    out = [value for _, value in result.events]
    return [value for value in out if kind is None or value & 0xF == kind]


def record_fields(value):
    return {"kind": value & 0xF, "cause": (value >> 4) & 0xF, "way": (value >> 8) & 3,
            "profile": (value >> 10) & 7, "static": (value >> 13) & 1, "set": (value >> 16) & 0xFF,
            "key": (value >> 24) & ((1 << 72) - 1), "value": value >> 96}


def read_value(result, cycle, reg=None):
    for entry in result.axi:
        if entry[0] == "R" and entry[1] == cycle + 1 and (reg is None or entry[4] == reg):
            return entry[3]
    raise ScenarioError(f"no read taken in cycle {cycle}")


def reasons(result, cycles):
    return [reason_of(verdict_at(result, cycle)) for cycle in cycles]


def first_window_end(result, after):
    for cycle in result.trace["window_end"]:
        if cycle >= after:
            return cycle
    raise ScenarioError(f"no window end after cycle {after}")


def insert_release_pairs(result):
    """Every insert record must be followed by exactly one release of the same entry."""
    live = {}
    for value in records(result):
        fields = record_fields(value)
        entry = (fields["key"], fields["set"], fields["way"])
        if fields["kind"] == REC_INSERT:
            if entry in live:
                return False
            live[entry] = True
        elif fields["kind"] == REC_RELEASE:
            if entry not in live:
                return False
            del live[entry]
    return True


def passed_bytes_bound(b, accepts, verdicts_of, lengths, now_of, ns_byte, tolerance):
    """Bytes passed by conforming headers over any interval stay within rate x t plus the tolerance."""
    worst = 0.0
    total = 0
    lowest = None
    for cycle in accepts:
        reason = reason_of(verdicts_of(cycle))
        if reason not in (RSN_CONFORM, RSN_DETECTED) or action_of(verdicts_of(cycle)) != 0:
            continue
        now = now_of(cycle)
        start = total - now / ns_byte
        lowest = start if lowest is None else min(lowest, start)
        total += lengths[cycle]
        excess = total - now / ns_byte - lowest - tolerance / ns_byte
        worst = max(worst, excess)
    b.check(worst <= 1e-6, f"{worst:.3f} bytes beyond rate x t plus the tolerance")
    return total


# scenarios

def prefix_stream(b, threshold=50, frames=10_417):
    b.note("one IPv4 /24 prefix every cycle: counting, detection, then policing at 10 and 2 times its rate")
    inc = 9_600
    b.time(0, TIME_BASE_NS, inc)
    b.ready(0, 1, 1)
    rate = (2048, 11)
    ns_byte = ns_per_byte(*rate)
    tolerance = 200_000
    b.configure(mode=mode_word(v4_len=24), threshold=threshold, detect_profile=1,
                profiles={1: {"rate": rate, "tolerance": tolerance, "action": 3}})
    src = b.prefix(ipv4=True, length=24)
    start = b.done + 4
    lengths = {}
    for offset in range(2 * frames):
        length = 1500 if offset < frames else 300
        cycle = start + offset
        lengths[cycle] = length
        b.header(cycle, src.desc(frame_len=length))
    tail = start + 2 * frames + 20
    b.reads(["CNT_HEADERS", "CNT_CONFORM", "CNT_EXCEED", "CNT_INSERT", "POL_OCCUPANCY", "STATUS"], tail)
    b.sw(OP_POL_READ, src.key(v4_len=24), tail + 12)
    b.sw_results(b.wnext + 12)

    def check(result):
        accepts = result.accepts
        b.check(accepts == list(range(start, start + 2 * frames)), "input stalled")
        seen = reasons(result, accepts[:threshold])
        b.check(seen == [RSN_NOT_LISTED] * (threshold - 1) + [RSN_DETECTED], f"detection not at header {threshold}")
        ns_at = {cycle: (cycle - start) * inc for cycle in accepts}

        def verdict(cycle):
            return verdict_at(result, cycle)
        for phase, factor in ((accepts[:frames], 10), (accepts[frames:], 2)):
            total = passed_bytes_bound(b, phase, verdict, lengths, ns_at.get, ns_byte, tolerance)
            span = len(phase) * inc
            b.check(total >= 0.99 * span / ns_byte, f"{factor}x phase passed {total} bytes, rate allows "
                    f"{span / ns_byte:.0f}")
            b.note(f"{factor} times the rate: {total} bytes passed against {span / ns_byte:.0f} at the rate")
    b.checks.append(check)


def regmap(b):
    b.note("reset values of every register, ranges, refused writes and SLVERR cases")
    b.time(0, TIME_BASE_NS, 3)
    prof = b.prof
    resets = {
        "ID": ID_VALUE, "STATUS": 0, "STICKY": 0, "CTRL": 0, "MODE": MODE_RESET, "WINDOW_MS": WINDOW_MS_RESET,
        "THRESHOLD": prof.threshold_reset, "HOLD_MS": HOLD_MS_RESET, "SCAN_INTERVAL": SCAN_INTERVAL_RESET,
        "DETECT_PROFILE": 0, "ACTIVE_MODE": MODE_RESET, "ACTIVE_WINDOW_MS": WINDOW_MS_RESET,
        "ACTIVE_THRESHOLD": prof.threshold_reset, "ACTIVE_HOLD_MS": HOLD_MS_RESET,
        "ACTIVE_SCAN_INTERVAL": SCAN_INTERVAL_RESET, "ACTIVE_DETECT_PROFILE": 0,
    }
    for index in range(prof.profiles):
        resets[profile_reg("RATE", index)] = RATE_RESET
        resets[profile_reg("TOLERANCE", index)] = TOLERANCE_RESET
        resets[profile_reg("ACTION", index)] = ACTION_RESET
    others = [name for name in b.regs if name not in resets]
    names = list(resets) + others

    # reset values from the first cycle after reset, one read per register
    b.reads(names, 0)

    # unmapped and misaligned addresses
    mapped = set(b.regs.values())
    holes = [addr for addr in range(0, 0x300, 4) if addr not in mapped]
    for addr in holes[:12] + [0x002, 0x011, 0xFFC, 0x800]:
        b.read(addr)
        b.write(addr, 0x1234_5678)

    # ranges at both ends of every shadow register
    cases = {
        "MODE": [mode_word(1, 1, 1, 1), mode_word(0, 0, 32, 64), mode_word(v4_len=0), mode_word(v4_len=33),
                 mode_word(v6_len=0), mode_word(v6_len=65), 0xFF80_C0FC | mode_word(0, 1, 8, 48)],
        "WINDOW_MS": [0, 1, 1000, 1001, 0xFFFF_FFFF],
        "THRESHOLD": [0, 1, prof.count_max, prof.count_max + 1 if prof.count_bits < 32 else 0x8000_0000],
        "HOLD_MS": [0, 1, 0x7FFF_FFFF, 0x8000_0000],
        "SCAN_INTERVAL": [3, 4, 2048, 2049],
        "DETECT_PROFILE": [prof.profiles - 1, prof.profiles, 7, 0],
        profile_reg("RATE", 0): [rate_word(1, 0), rate_word(4095, 31), rate_word(0, 5), 0x0009_0800],
        profile_reg("TOLERANCE", prof.profiles - 1): [0, 1, 0xFFFF_FFFF],
        profile_reg("ACTION", 1): [0, 1, 3, 4, 2],
        "OP_ARG": [0x7FFF_FFFF, 0x8000_0000, 0],
        "WSALT_LO": [0xA5A5_5A5A], "WSALT_HI": [0x0123_4567],
        "OP_KEY0": [0xFFFF_FFFF], "OP_KEY1": [0x8000_0001], "OP_KEY2": [0xC3],
    }
    cases[profile_reg("RATE", prof.profiles - 1)] = [0xFFE0_F001, 0x0001_F000]
    cases[profile_reg("ACTION", 0)] = [0xFFFF_FFFD, 0xFFFF_FFFC]
    cases["DETECT_PROFILE"] += [0xFFFF_FFF8 | (prof.profiles - 1)]
    cases["OP_KEY2"] += [0xFFFF_FF5A]
    cycle = b.rnext + 4
    for reg, values in cases.items():
        for value in values:
            at = b.write(reg, value, cycle)
            b.read(reg, at + 2)
            cycle = b.rnext
    # read-only registers and partial strobes
    for reg in ("ID", "STATUS", "ACTIVE_MODE", "CNT_HEADERS", "POL_OCCUPANCY", "MS_NOW", "PSALT_GEN",
                "OP_STATUS", "OP_RES_ESTIMATE"):
        at = b.write(reg, 0x5A5A_5A5A, cycle)
        b.read(reg, at + 2)
        cycle = b.rnext
    for strb in (0x1, 0x3, 0x7, 0x8, 0x0):
        at = b.write("WINDOW_MS", 20, cycle, strb)
        b.read("WINDOW_MS", at + 2)
        cycle = b.rnext

    # commit of the shadow values, a second commit while the first is pending
    b.write("WINDOW_MS", 7, cycle)
    at = b.write("CTRL", 1, cycle)
    b.write("CTRL", 1, at + 1)
    b.reads(["STATUS", "ACTIVE_WINDOW_MS", "ACTIVE_MODE", "ACTIVE_THRESHOLD", "ACTIVE_HOLD_MS",
             "ACTIVE_SCAN_INTERVAL", "ACTIVE_DETECT_PROFILE"], at + 1)

    # op commands: bad codes and profiles during initialization, one op taken, a second while busy
    cycle = b.rnext + 4
    bad = [0, 5, 6, 7] + ([1 | prof.profiles << 4] if prof.profiles < 8 else [])
    for data in bad:
        b.write("OP_CMD", data, cycle)
    b.reads(["OP_STATUS", "OP_CMD", "STATUS"], b.wnext)
    at = b.sw(OP_POL_READ, 0x12_3456_789A_BCDE_F012, b.wnext)
    b.write("OP_CMD", OP_POL_READ, at + 2)
    b.reads(["OP_STATUS", "STATUS", "OP_CMD"], at + 1)

    # policer salt while the table is empty, then with an entry in it
    after = b.done + 20
    b.write("PSALT_LO", 0x1111_2222, after)
    b.write("PSALT_HI", 0x3333_4444, after)
    b.reads(["PSALT_LO", "PSALT_HI", "PSALT_GEN"], b.wnext)
    at = b.sw(OP_POL_INSERT, 0x01_0000_0000_0A0B_0C00, b.wnext + 10, arg=500, profile=prof.profiles - 1)
    b.reads(["OP_STATUS", "STATUS", "POL_OCCUPANCY"], at + 30)
    b.write("PSALT_LO", 0x5555_6666, b.rnext)
    b.reads(["PSALT_LO", "PSALT_GEN", "OP_STATUS", "OP_RES_EXPIRY", "OP_RES_TAT0", "OP_RES_TAT1", "OP_RES_TAT2"],
            b.wnext)

    # sticky clear and window salt staging
    b.write("STICKY", 7, b.rnext)
    b.write("CTRL", 2, b.wnext)
    b.reads(["STICKY", "STATUS"], b.wnext)
    b.reads(names, b.rnext + 4)


def random_traffic(b, cycles=6000, prefixes=60, ops=False, reset=False, stalls=True, churn=False):
    b.note("random traffic, modes, commits and backpressure on both streams" + (", software ops" if ops else ""))
    prof = b.prof
    formal = b.profile == "formal"
    # a mode commit waits for a tick, so the bus must tick well within the run
    inc = b.rng.choice([1_000, 10_000, 40_000])
    b.time(0, TIME_BASE_NS + b.rng.getrandbits(40), inc)
    b.ready(0, 1, 1)
    threshold = b.rng.randint(3, 10)
    # churn: short holds, sparse traffic and policer salt writes, so that entries come and go
    holds = [1, 2, 3] if churn else [20, 200, 5000]
    gaps = [0, 1, 3, 8, 30] if churn else [0, 0, 1, 2, 5, 20]
    profiles = {}
    for index in range(prof.profiles):
        profiles[index] = {"rate": (b.rng.randint(1, 4095), 8 + (index * 3 + b.rng.randint(0, 2)) % 11),
                           "tolerance": b.rng.choice([2_000, 50_000, 1_000_000]),
                           "action": b.rng.randint(1, 3)}
    # few modes, so that software keys and traffic meet
    modes = [(direction, metric, v4_len, v6_len) for direction in (0, 1) for metric in (0, 1)
             for v4_len in (24, 32) for v6_len in (48, 64)]
    b.configure(threshold=threshold, window_ms=b.rng.choice([1, 2, 5, 100]), hold_ms=b.rng.choice(holds),
                scan_interval=b.rng.choice([4, 8, 64]), detect_profile=b.rng.randrange(prof.profiles),
                mode=mode_word(*b.rng.choice(modes)), profiles=profiles)
    pool = [b.prefix(ipv4=b.rng.random() < 0.7) for _ in range(prefixes)]
    start = b.done + 5
    cycle = start
    end = start + cycles
    while cycle < end:
        burst = b.rng.randint(1, 60)
        for _ in range(burst):
            src = b.rng.choice(pool)
            b.header(cycle, src.desc(frame_len=b.rng.choice([0, 64, 200, 1500, 9000]),
                                     direction=b.rng.getrandbits(1)))
            cycle += 1
        cycle += b.rng.choice(gaps)
    if stalls:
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
        if choice < 0.12:
            b.configure(at=cycle, mode=mode_word(*b.rng.choice(modes)))
        elif choice < 0.25:
            index = b.rng.randrange(prof.profiles)
            b.configure(at=cycle, threshold=b.rng.randint(2, 12),
                        profiles={index: {"rate": (b.rng.randint(1, 4095), b.rng.randint(8, 18)),
                                          "tolerance": b.rng.choice([1_000, 30_000, 400_000])}})
        elif choice < 0.3:
            b.write("WSALT_LO", b.rng.getrandbits(32), cycle)
            b.write("WSALT_HI", b.rng.getrandbits(32), cycle)
            b.write("CTRL", 2, cycle)
        elif choice < 0.4 and churn:
            b.write(b.rng.choice(["PSALT_LO", "PSALT_HI"]), b.rng.getrandbits(32), cycle)
            b.configure(at=cycle, hold_ms=b.rng.choice(holds), scan_interval=b.rng.choice([4, 5, 16]))
        elif choice < 0.6 and ops:
            src = b.rng.choice(pool)
            op = b.rng.choice([OP_POL_INSERT, OP_POL_INSERT, OP_POL_DELETE, OP_POL_READ, OP_CMS_READ])
            direction, _, v4_len, v6_len = b.rng.choice(modes)
            key = src.key(direction, v4_len, v6_len)
            b.sw(op, key, cycle, arg=b.rng.choice([0, 1, 5, 40]), profile=b.rng.randrange(prof.profiles),
                 static=b.rng.random() < 0.2)
            b.sw_results(b.wnext + 14, counts=True)
        else:
            b.reads(b.rng.sample(list(CHECK_REGISTERS) + ["MS_NOW", "EPOCH", "CNT_SCAN_WAIT", "PSALT_GEN"], 3),
                    cycle)
        cycle = max(b.wnext, b.rnext) + b.rng.randint(10, 200)
    tail = end + 400
    if reset:
        point = start + b.rng.randint(cycles // 3, 2 * cycles // 3)
        accepted = [c for c in b.probe().accepts if c >= point]
        b.check(accepted, "no header accepted after the reset point")
        reset_at = accepted[0] + b.rng.randint(1, prof.pipe_last - 1)
        length = b.rng.choice([1, 2, 5, 9])
        b.stim.rst(reset_at, length)
        tail += length + prof.init_done_cycle

        def check(result):
            in_flight = [c for c in result.accepts if reset_at - prof.pipe_last < c < reset_at]
            b.check(in_flight, "no header in flight at the reset")
            b.check(any(c > reset_at for c in result.accepts), "no header after the reset")
        b.checks.append(check)
    b.ready(tail - 200, verdict=1, event=1)
    b.counters(tail)

    def check_mix(result):
        seen = {reason_of(v) for _, v in result.verdicts}
        b.check({RSN_DETECTED, RSN_CONFORM, RSN_EXCEED} <= seen, f"reasons {sorted(seen)} in the run")
    b.checks.append(check_mix)


def setup(b, inc=40_000, **config):
    b.time(0, TIME_BASE_NS, inc)
    b.ready(0, 1, 1)
    if config:
        b.configure(**config)


def same_set(b, first, count, **mode):
    target = first.pol_set(**mode)
    return [b.find(lambda p: p.pol_set(**mode) == target and p.key(**mode) != first.key(**mode),
                   ipv4=first.ipv4, length=first.length) for _ in range(count)]


def row_collision(b, threshold=40):
    b.note("two prefixes share the counter of one row and keep their own estimates through the other rows")
    setup(b, threshold=threshold)
    first = b.prefix()
    rows = first.rows()
    second = b.find(lambda p: p.rows()[2] == rows[2] and all(p.rows()[r] != rows[r] for r in (0, 1, 3)))
    start = b.done + 10
    cycle = start
    for index in range(threshold - 5):
        b.header(cycle, first.desc())
        cycle += 1
    for index in range(threshold):
        b.header(cycle, second.desc())
        b.header(cycle + 1, first.desc(frame_len=100))
        cycle += 2
    crossing = cycle - 2
    b.sw(OP_CMS_READ, second.key(), cycle + 4)
    b.sw_results(b.wnext + 14, counts=True)
    b.sw(OP_CMS_READ, first.key(), b.rnext + 2)
    b.sw_results(b.wnext + 14, counts=True)

    def check(result):
        seen = reasons(result, range(start + threshold - 5, crossing + 1, 2))
        b.check(seen == [RSN_NOT_LISTED] * (threshold - 1) + [RSN_DETECTED], "second prefix not detected at its own count")
        first_seen = reasons(result, [start + threshold - 5 + 2 * index + 1 for index in range(threshold)])
        b.check(first_seen[4] == RSN_DETECTED, f"first prefix not detected at its own count: {first_seen[:8]}")
    b.checks.append(check)


def full_set(b, threshold=6, window_ms=20):
    b.note("a prefix reaches the threshold in a policer set whose four ways hold live entries")
    setup(b, threshold=threshold, window_ms=window_ms, hold_ms=100_000)
    scanner = b.prefix()
    fillers = same_set(b, scanner, 5)
    for index, other in enumerate(fillers[:4]):
        b.sw(OP_POL_INSERT, other.key(), b.done + 16 * index, arg=0, profile=index % b.prof.profiles,
             static=index == 0)
    b.sw(OP_POL_INSERT, fillers[4].key(), b.done + 80, arg=5)
    b.sw_results(b.wnext + 14)
    start = b.done + 140
    cycle = start
    for index in range(3 * threshold):
        b.header(cycle, scanner.desc())
        cycle += 2
    # two windows later the set is still full, and one more overflow record is allowed
    cycle += 25 * window_ms * 2
    for index in range(threshold + 2):
        b.header(cycle, scanner.desc())
        cycle += 1
    b.sw(OP_POL_DELETE, fillers[2].key(), cycle + 10)
    after = b.wnext + 20
    for index in range(threshold + 2):
        b.header(after + index, scanner.desc())
    b.counters(after + 40)

    def check(result):
        got = reasons(result, [start + 2 * index for index in range(3 * threshold)])
        b.check(got == [RSN_NOT_LISTED] * (threshold - 1) + [RSN_REFUSED] * (2 * threshold + 1),
                f"reasons in the full set {got}")
        overflows = records(result, REC_OVERFLOW)
        b.check(len(overflows) == 2, f"{len(overflows)} overflow records, two expected")
        b.check(RSN_DETECTED in reasons(result, range(after, after + threshold + 2)), "no insert after the delete")
    b.checks.append(check)


def expired_beside_free(b, threshold=5, hold_ms=2):
    b.note("a prefix's own expired, unreleased entry sits beside a free way when it reaches the threshold again")
    setup(b, threshold=threshold, window_ms=1000, hold_ms=hold_ms, scan_interval=2048)
    src = b.find(lambda p: p.pol_set() > 8)
    other = b.find(lambda p: p.pol_set() > 8)
    start = b.done + 10
    for index in range(threshold):
        b.header(start + index, src.desc())
    # the entry expires after hold_ms ticks of 25 cycles and no scan op reaches its set
    later = start + 25 * (hold_ms + 2)
    for index in range(3):
        b.header(later + index, src.desc())
    b.sw(OP_POL_INSERT, other.key(), later + 20, arg=1, profile=1)
    b.sw(OP_POL_READ, other.key(), later + 140)
    b.sw_results(b.wnext + 14)
    b.sw(OP_POL_INSERT, other.key(), b.rnext + 2, arg=7, static=True)
    b.sw_results(b.wnext + 14)
    b.sw(OP_POL_READ, src.key(), b.rnext + 2)
    b.sw_results(b.wnext + 14)
    b.counters(b.rnext + 2)

    def check(result):
        b.check(reason_of(verdict_at(result, start + threshold - 1)) == RSN_DETECTED, "first detection missing")
        b.check(reason_of(verdict_at(result, later)) == RSN_DETECTED, "expired entry not replaced by a new detection")
        causes = [(f["kind"], f["cause"], f["way"]) for f in map(record_fields, records(result))
                  if f["key"] == src.key()]
        b.check(causes == [(REC_INSERT, 0, 0), (REC_RELEASE, CAUSE_REL_REUSE, 0), (REC_INSERT, 0, 0)],
                f"records of the prefix {causes}")
        others = [(f["kind"], f["cause"]) for f in map(record_fields, records(result)) if f["key"] == other.key()]
        b.check(others == [(REC_INSERT, 1), (REC_RELEASE, CAUSE_REL_REUSE), (REC_INSERT, 1)],
                f"records of the software key {others}")
    b.checks.append(check)


def burst_bound(b, frames=400):
    b.note("1 Gb/s profile, tolerance of one 1,500-byte frame, frames at ten times the rate on a fresh entry")
    inc = 1_200
    rate = (2048, 8)
    tolerance = 12_000
    setup(b, inc=inc, profiles={1: {"rate": rate, "tolerance": tolerance, "action": 1}})
    src = b.prefix(ipv4=False)
    at = b.sw(OP_POL_INSERT, src.key(), b.done, profile=1, static=True)
    start = at + 40
    lengths = {}
    for index in range(frames):
        lengths[start + index] = 1500
        b.header(start + index, src.desc(frame_len=1500))
    b.sw(OP_POL_READ, src.key(), start + frames + 20)
    b.sw_results(b.wnext + 14)

    def check(result):
        got = reasons(result, range(start, start + 12))
        b.check(got[:2] == [RSN_CONFORM, RSN_EXCEED], f"first two frames {got[:2]}")
        total = passed_bytes_bound(b, result.accepts, lambda c: verdict_at(result, c), lengths,
                                   lambda c: (c - start) * inc, ns_per_byte(*rate), tolerance)
        span = frames * inc
        b.check(total >= 0.99 * span / ns_per_byte(*rate) - 1500, f"{total} bytes passed")
    b.checks.append(check)


def ipv6_direction(b, threshold=1000):
    b.note("two IPv6 /64 prefixes that differ only in their top bits, then a commit of the key direction")
    setup(b, threshold=threshold, profiles={0: {"rate": (4095, 20), "tolerance": 1_000, "action": 3}})
    first = Prefix(b, 0x2001_0DB8_0000_0001 << 64, False, 64)
    second = Prefix(b, 0x3001_0DB8_0000_0001 << 64, False, 64)
    b.check(first.key() >> 64 == second.key() >> 64, "the two prefixes differ in their tags")
    b.sw(OP_POL_INSERT, first.key(), b.done, profile=0, static=True)
    start = b.done + 40
    for index in range(20):
        b.header(start + 2 * index, first.desc())
        b.header(start + 2 * index + 1, second.desc())
    flip = b.configure(at=start + 60, mode=mode_word(direction=1))
    later = flip + 200
    for index in range(20):
        b.header(later + 2 * index, first.desc(direction=1))
        b.header(later + 2 * index + 1, first.desc(direction=0))
    b.counters(later + 60)

    def check(result):
        got = reasons(result, range(start, start + 40))
        b.check(got[0::2][1:] == [RSN_EXCEED] * 19 and set(got[1::2]) == {RSN_NOT_LISTED},
                f"source keyed verdicts {got}")
        got = reasons(result, range(later, later + 40))
        b.check(set(got) == {RSN_NOT_LISTED}, f"destination keyed headers policed {got}")
    b.checks.append(check)


def hold_refresh(b, hold_ms=20, duration_ms=120, threshold=8):
    b.note("a detected prefix under sustained excess stays listed beyond its hold time and is released after it stops")
    inc = 40_000
    rate = (2048, 14)
    setup(b, inc=inc, threshold=threshold, hold_ms=hold_ms, scan_interval=4, detect_profile=1,
          profiles={1: {"rate": rate, "tolerance": 2_000_000, "action": 2}})
    src = b.prefix()
    start = b.done + 10
    cycles = duration_ms * 25
    for offset in range(0, cycles, 2):
        b.header(start + offset, src.desc(frame_len=1500))
    stop = start + cycles
    b.sw(OP_POL_READ, src.key(), stop + 5)
    b.sw_results(b.wnext + 14)
    b.counters(stop + (hold_ms + 5) * 25 + 256 * 4 * 2)

    def check(result):
        got = reasons(result, range(start, stop, 2))
        first = got.index(RSN_DETECTED)
        b.check(set(got[first + 1:]) <= {RSN_CONFORM, RSN_EXCEED}, "prefix left the list under excess")
        b.check(got.count(RSN_EXCEED) > 100, "too few exceeding headers")
        released = [f for f in map(record_fields, records(result, REC_RELEASE)) if f["key"] == src.key()]
        b.check(len(released) == 1 and released[0]["cause"] == CAUSE_REL_EXPIRY, f"releases {released}")
    b.checks.append(check)


def count_saturation(b, frame_len=30_000):
    b.note("formal size: counters saturate at 2^16 - 1 while the policer set of the prefix is full")
    prof = b.prof
    setup(b, threshold=prof.count_max, mode=mode_word(metric=1), hold_ms=50_000)
    src = b.prefix()
    fillers = same_set(b, src, 4)
    for index, other in enumerate(fillers):
        b.sw(OP_POL_INSERT, other.key(), b.done + 16 * index, static=True, profile=index % prof.profiles)
    start = b.done + 100
    for index in range(8):
        b.header(start + index, src.desc(frame_len=frame_len))
    b.sw(OP_CMS_READ, src.key(), start + 20)
    b.sw_results(b.wnext + 14, counts=True)
    b.counters(b.rnext + 2)

    def check(result):
        got = reasons(result, range(start, start + 8))
        b.check(got == [RSN_NOT_LISTED] * 2 + [RSN_REFUSED] * 6, f"reasons {got}")
    b.checks.append(check)


def window_rollover(b, windows=12, threshold=30):
    b.note("one prefix every cycle across 1 ms windows, its count restarts every window")
    setup(b, inc=40_000, window_ms=1, threshold=threshold, mode=mode_word(metric=1))
    src = b.prefix(ipv4=False, length=48)
    start = b.done + 3
    count = windows * 25
    for offset in range(count):
        b.header(start + offset, src.desc(frame_len=1))
    b.sw(OP_CMS_READ, src.key(), start + count + 5)
    b.sw_results(b.wnext + 14, counts=True)

    def check(result):
        got = {reason_of(v) for _, v in result.verdicts}
        b.check(got == {RSN_NOT_LISTED}, f"reasons {got}")
        ends = [c for c in result.trace["window_end"] if start <= c < start + count]
        b.check(len(ends) >= windows - 1, "too few window ends")
    b.checks.append(check)


def crossing_rollover(b, threshold=12):
    b.note("a header reaches the threshold in the window end cycle, another prefix one cycle later")
    setup(b, inc=40_000, window_ms=1, threshold=threshold)
    end = first_window_end(b.probe(b.done + 200), b.done + 40)
    first = b.prefix()
    second = b.find(lambda p: all(x != y for x, y in zip(p.rows(), first.rows())))
    for index in range(threshold):
        b.header(end - 2 * (threshold - 1) + 2 * index, first.desc())
    for index in range(threshold):
        b.header(end - 2 * (threshold - 1) + 2 * index + 1, second.desc())
    for index in range(threshold):
        b.header(end + 3 + index, second.desc())

    def check(result):
        b.check(end in result.trace["window_end"], "window end moved")
        b.check(reason_of(verdict_at(result, end)) == RSN_DETECTED, "no detection in the window end cycle")
        b.check(reason_of(verdict_at(result, end + 1)) == RSN_NOT_LISTED, "second prefix counted across windows")
        b.check(reason_of(verdict_at(result, end + 1 + threshold)) == RSN_DETECTED,
                "second prefix not detected in the new window")
    b.checks.append(check)


def sw_delete_in_flight(b, threshold=6):
    b.note("software deletes a key while the header that inserts it is in flight, and before it")
    setup(b, threshold=threshold)
    src = b.prefix()
    start = b.done + 20
    for index in range(threshold - 1):
        b.header(start + index, src.desc())
    crossing = start + threshold - 1
    b.header(crossing, src.desc())
    # the op becomes pending behind the crossing header and takes the first free cycle
    b.sw(OP_POL_DELETE, src.key(), crossing - 8)
    for index in range(12):
        b.header(crossing + 2 + index, src.desc())
    b.sw_results(crossing + 40)
    other = b.prefix()
    later = b.rnext + 20
    b.sw(OP_POL_DELETE, other.key(), later - 8)
    for index in range(threshold):
        b.header(later + index + (1 if index == threshold - 1 else 0), other.desc())
    b.sw_results(later + 40)
    b.counters(b.rnext + 4)

    def check(result):
        op = result.trace["sw"][0]
        b.check(op == crossing + 1, f"delete injected in cycle {op}, not right behind the insert")
        b.check(reason_of(verdict_at(result, crossing)) == RSN_DETECTED, "no detection")
        b.check(reason_of(verdict_at(result, crossing + 2)) == RSN_DETECTED, "header behind the delete not detected")
        causes = [(f["kind"], f["cause"]) for f in map(record_fields, records(result)) if f["key"] == src.key()]
        b.check(causes[:3] == [(REC_INSERT, 0), (REC_RELEASE, CAUSE_REL_DELETE), (REC_INSERT, 0)],
                f"records {causes}")
    b.checks.append(check)


def sw_shorten_hold(b, threshold=4):
    b.note("software shortens a listed prefix's hold to 1 ms while the prefix sends, headers just after the tick")
    setup(b, threshold=threshold, hold_ms=100_000, detect_profile=0,
          profiles={0: {"rate": (1, 0), "tolerance": 1_000_000, "action": 3}})
    src = b.prefix()
    ticks = b.probe(b.done + 400).trace["tick"]
    tick = next(c for c in ticks if c > b.done + 150)
    gap = tick - 3
    start = b.done + 20
    for cycle in range(start, tick + 40):
        if cycle != gap:
            b.header(cycle, src.desc())
    b.sw(OP_POL_INSERT, src.key(), gap - 12, arg=1, profile=1)
    b.sw_results(tick + 60)
    b.counters(b.rnext + 2)

    def check(result):
        b.check(result.trace["sw"] == [gap], f"insert injected in {result.trace['sw']}, not in cycle {gap}")
        b.check(reason_of(verdict_at(result, tick)) == RSN_CONFORM, "header in the tick cycle not listed")
        b.check(reason_of(verdict_at(result, tick + 1)) == RSN_DETECTED,
                "first header after the tick did not count and insert")
    b.checks.append(check)


def profile_commit(b, threshold=3, commits=4):
    b.note("commits change the detected prefix's profile while it sends every cycle")
    inc = 1_000
    setup(b, inc=inc, threshold=threshold, detect_profile=1,
          profiles={1: {"rate": (2048, 9), "tolerance": 100_000, "action": 1}})
    src = b.prefix()
    start = b.done + 10
    cycles = 3000
    for offset in range(cycles):
        b.header(start + offset, src.desc(frame_len=b.rng.choice([64, 300, 1500])))
    settings = [((2048, 6), 3), ((4095, 11), 2), ((1000, 9), 1), ((3000, 9), 3)]
    for index in range(commits):
        rate, action = settings[index % len(settings)]
        b.configure(at=start + 300 + 600 * index, profiles={1: {"rate": rate, "action": action}})
    b.counters(start + cycles + 30)

    def check(result):
        flips = [c for c in result.trace["commit"] if c > start]
        b.check(len(flips) == commits, f"{len(flips)} commits applied")
        for flip, (rate, action) in zip(flips, settings):
            after = [action_of(verdict_at(result, c)) for c in range(flip + 1, flip + 300)
                     if reason_of(verdict_at(result, c)) == RSN_EXCEED]
            b.check(after and set(after) == {action}, f"actions after the commit in {flip}: {set(after)}")
    b.checks.append(check)


def mode_change_mid_scan(b, threshold=20):
    b.note("a key-mode commit while a sketch pass is half done, with listed and counted prefixes on both sides")
    setup(b, inc=40_000, threshold=threshold, window_ms=4, hold_ms=6, scan_interval=4)
    pool = [b.prefix(ipv4=b.rng.random() < 0.6, length=24) for _ in range(30)]
    start = b.done + 10
    cycles = 8000
    cycle = start
    while cycle < start + cycles:
        src = b.rng.choice(pool[:8]) if b.rng.random() < 0.5 else b.rng.choice(pool)
        b.header(cycle, src.desc(frame_len=b.rng.randint(40, 1500)))
        cycle += b.rng.choice([1, 1, 2, 3])
    flip = b.configure(at=start + cycles // 2, mode=mode_word(v4_len=24, v6_len=40), threshold=threshold // 2)
    b.counters(start + cycles + 400)

    def check(result):
        applied = [c for c in result.trace["commit"] if c > flip]
        b.check(applied and applied[0] in result.trace["window_end"], "mode commit did not end a window")
        scans = [entry[1] for entry in result.trace["scan"] if entry[0] < applied[0]]
        b.check(0 < scans[-1] < b.prof.cms_depth - 1, f"scan pointer {scans[-1]} not mid-pass at the commit")
        b.check(insert_release_pairs(result), "insert and release records do not pair")
    b.checks.append(check)


def time_wrap(b, threshold=5):
    b.note("the time bus wraps through zero and later steps back by 10 s, with a listed prefix sending")
    inc = 40_000
    wrap_at = b.done + 400
    first_ns = (1 << 64) - wrap_at * inc
    b.time(0, first_ns, inc)
    b.ready(0, 1, 1)
    b.configure(threshold=threshold, window_ms=2, hold_ms=30, detect_profile=1,
                profiles={1: {"rate": (2048, 12), "tolerance": 200_000, "action": 3}})
    src = b.prefix()
    start = b.done + 50
    step = wrap_at + 700
    b.time(step, (step * inc + first_ns - 10_000_000_000) & ((1 << 64) - 1), inc)
    for offset in range(0, 1600, 2):
        b.header(start + offset, src.desc(frame_len=800))
    b.counters(start + 1700)
    b.reads(["MS_NOW", "EPOCH", "CNT_TIME_STEP"], b.rnext)

    def check(result):
        b.check(result.trace["step"] == [step], f"steps {result.trace['step']}")
        ticks = result.trace["tick"]
        b.check(any(wrap_at <= c < wrap_at + 30 for c in ticks), "no tick right after the wrap")
        after = [c - step for c in ticks if c > step]
        b.check(after and after[0] == 25, f"first tick {after[:1]} cycles after the step, 25 expected")
    b.checks.append(check)


def release_bound(b, interval=4, entries=24, hold_ms=2):
    b.note(f"expired entries are released within one policer pass at a scan interval of {interval} cycles")
    inc = 40_000
    setup(b, inc=inc, scan_interval=interval, hold_ms=hold_ms, threshold=3)
    keys = [b.prefix(ipv4=b.rng.random() < 0.5) for _ in range(entries)]
    at = b.done
    for index, src in enumerate(keys):
        at = b.sw(OP_POL_INSERT, src.key(), at + 14, arg=1 + index % 4) + 1
    pass_cycles = b.prof.pol_sets * interval
    end = at + 5 * 25 + pass_cycles + 200
    b.counters(end)

    def check(result):
        ticks = result.trace["tick"]
        visits = [(cycle, pol_set) for cycle, _, pol_set, _ in result.trace["scan"] if pol_set is not None]
        released = records(result, REC_RELEASE)
        b.check(len(released) == entries, f"{len(released)} of {entries} entries released")
        worst = 0
        for value in released:
            fields = record_fields(value)
            expired = ticks[fields["value"] - 1] + 1
            visit = next(cycle for cycle, visited in visits if visited == fields["set"] and cycle >= expired)
            delay = visit + 9 - expired
            worst = max(worst, delay)
        bound = pass_cycles + 23
        b.check(worst <= bound, f"worst release delay {worst} cycles, bound {bound}")
        b.note(f"worst release delay {worst} cycles, bound {bound}")
    b.checks.append(check)


def starve_policing(b, windows=80):
    b.note("a listed prefix sends every cycle at ten times its rate with no free cycle past the sketch overdue limit")
    inc = 40_000
    rate = (2048, 12)
    tolerance = 400_000
    setup(b, inc=inc, window_ms=1, threshold=50, profiles={2 % b.prof.profiles: {"rate": rate,
                                                                                 "tolerance": tolerance}})
    src = b.prefix()
    other = b.prefix()
    b.sw(OP_POL_INSERT, src.key(), b.done, profile=2 % b.prof.profiles, static=True)
    start = b.done + 60
    cycles = windows * 25
    lengths = {}
    length = int(inc / ns_per_byte(*rate) * 10)
    for offset in range(cycles):
        cycle = start + offset
        if offset % 50 == 49:
            b.header(cycle, other.desc(frame_len=64))
            lengths[cycle] = 64
        else:
            b.header(cycle, src.desc(frame_len=length))
            lengths[cycle] = length
    b.counters(start + cycles + 40)
    b.sw(OP_CMS_READ, other.key(), b.rnext + 4)
    b.sw_results(b.wnext + 14, counts=True)

    def check(result):
        mine = [c for c in result.accepts if start <= c < start + cycles and lengths[c] == length]
        total = passed_bytes_bound(b, mine, lambda c: verdict_at(result, c), lengths, lambda c: (c - start) * inc,
                                   ns_per_byte(*rate), tolerance)
        span = cycles * inc
        b.check(total >= 0.99 * span / ns_per_byte(*rate) * 49 / 50 - length, f"{total} bytes passed")
        b.check(not any(start <= entry[0] < start + cycles for entry in result.trace["scan"]),
                "a scan op found a free cycle")
    b.checks.append(check)


def event_loss(b, threshold=3, prefixes=120):
    b.note("the collector stalls while many prefixes are detected and released, records are lost and counted")
    setup(b, inc=40_000, threshold=threshold, hold_ms=1, scan_interval=4)
    b.ready(0, event=0)
    pool = [b.prefix() for _ in range(prefixes)]
    start = b.done + 10
    cycle = start
    for src in pool:
        for _ in range(threshold):
            b.header(cycle, src.desc())
            cycle += 1
        cycle += 1
    b.ready(cycle + 3000, event=1)
    b.counters(cycle + 3100)
    b.reads(["CNT_EVT_LOSS", "STICKY"], b.rnext)

    def check(result):
        b.check(result.trace["lost"], "no record lost")
    b.checks.append(check)


def reset_mid(b, threshold=4):
    b.note("resets of several lengths in mid-traffic, with register accesses and a descriptor in the first cycle after")
    prof = b.prof
    setup(b, inc=40_000, threshold=threshold, hold_ms=5)
    pool = [b.prefix() for _ in range(6)]
    cycle = b.done + 5
    resets = []
    for length in (1, 3, 12):
        stop = cycle + 300
        while cycle < stop:
            b.header(cycle, b.rng.choice(pool).desc())
            cycle += 1
        b.ready(cycle - 30, event=0)
        b.ready(cycle - 5, verdict=0)
        b.sw(OP_POL_INSERT, pool[0].key(), cycle - 20, arg=3)
        at = cycle - 4
        b.stim.rst(at, length)
        resets.append((at, length))
        first = at + length
        b.ready(first, verdict=1, event=1)
        b.wnext = b.rnext = first
        b.write("THRESHOLD", threshold, first)
        b.read("CNT_HEADERS", first)
        b.header(first, pool[1].desc())
        b.write("CTRL", 1, first + 1)
        b.reads(["STATUS", "ACTIVE_THRESHOLD", "POL_OCCUPANCY"], first + 2)
        cycle = first + prof.init_done_cycle + 2

    b.counters(cycle + 40)

    def check(result):
        b.check(result.trace["reset"] == [at for at, _ in resets], f"resets {result.trace['reset']}")
        for at, length in resets:
            first = at + length
            b.check(first + prof.init_done_cycle in result.accepts, "descriptor not taken when initialization ended")
    b.checks.append(check)


def latency_trace(b, headers=200_000, prefixes=3000):
    b.note("200,000 headers at one per clock with verdict ready high, no stall and fixed latency")
    setup(b, inc=1_000, threshold=200, mode=mode_word(metric=0, v4_len=24, v6_len=48))
    pool = [b.prefix(ipv4=b.rng.random() < 0.6) for _ in range(prefixes)]
    start = b.done
    for offset in range(headers):
        src = pool[min(int(b.rng.expovariate(1 / 300)), prefixes - 1)]
        b.header(start + offset, src.desc(frame_len=b.rng.choice([64, 576, 1500])))

    def check(result):
        b.check(result.accepts == list(range(start, start + headers)), "input stalled")
        b.check(all(v - a == 11 for a, (v, _) in zip(result.accepts, result.verdicts)), "latency not 11")
    b.checks.append(check)


def same_set_storm(b, cycles=5000, threshold=4):
    b.note("eight prefixes of one policer set and two of another meet at every distance, with software ops and scans")
    prof = b.prof
    setup(b, inc=40_000, threshold=threshold, window_ms=2, hold_ms=3, scan_interval=4, detect_profile=1,
          profiles={0: {"rate": (2048, 14), "tolerance": 100_000, "action": 1},
                    1: {"rate": (3000, 12), "tolerance": 300_000, "action": 3}})
    first = b.prefix()
    crowd = [first] + same_set(b, first, 7)
    second = b.prefix()
    crowd += [second] + same_set(b, second, 1)
    start = b.done + 10
    cycle = start
    recent = []
    while cycle < start + cycles:
        if recent and b.rng.random() < 0.6:
            src = recent[-b.rng.randint(1, min(len(recent), 8))]
        else:
            src = b.rng.choice(crowd)
        b.header(cycle, src.desc(frame_len=b.rng.choice([64, 512, 1500])))
        recent = (recent + [src])[-8:]
        cycle += 1 if b.rng.random() < 0.85 else b.rng.randint(2, 6)
    cycle = start
    while cycle < start + cycles:
        src = b.rng.choice(crowd)
        op = b.rng.choice([OP_POL_INSERT, OP_POL_DELETE, OP_POL_READ, OP_CMS_READ])
        b.sw(op, src.key(), cycle, arg=b.rng.choice([0, 2, 5]), profile=b.rng.randrange(prof.profiles),
             static=b.rng.random() < 0.1)
        b.sw_results(b.wnext + 20, counts=op == OP_CMS_READ)
        cycle = b.rnext + b.rng.randint(5, 60)
    b.counters(start + cycles + 100)

    def check(result):
        seen = {reason_of(v) for _, v in result.verdicts}
        b.check(seen == {RSN_NOT_LISTED, RSN_CONFORM, RSN_EXCEED, RSN_DETECTED, RSN_REFUSED},
                f"reasons {sorted(seen)}")
        b.check(insert_release_pairs(result), "insert and release records do not pair")
    b.checks.append(check)


def psalt_stale(b, threshold=3):
    b.note("policer salt writes against inserts in flight: stale header and software inserts, and a write in the "
           "cycle of an S8 store")
    setup(b, inc=40_000, threshold=threshold)
    src = b.prefix()
    start = b.done + 20
    for index in range(threshold):
        b.header(start + index, src.desc())
    crossing = start + threshold - 1
    b.write("PSALT_LO", 0x0BAD_F00D, crossing + 4)
    for index in range(2):
        b.header(crossing + 12 + index, src.desc())
    b.write("PSALT_HI", 0x1234_5678, crossing + 40)
    b.reads(["PSALT_LO", "PSALT_HI", "PSALT_GEN", "POL_OCCUPANCY"], b.wnext)
    b.sw(OP_POL_DELETE, src.key(), b.rnext + 4)
    b.sw_results(b.wnext + 14)
    other = b.prefix()
    # op injected in the cycle after its command, the salt write three cycles later
    at = b.sw(OP_POL_INSERT, other.key(), b.rnext + 4, arg=9)
    b.write("PSALT_LO", 0x2222_3333, at + 3)
    b.sw_results(b.wnext + 14)
    # the salt write meets the S8 store of the next insert
    at = b.sw(OP_POL_INSERT, other.key(), b.rnext + 4, arg=9)
    b.write("PSALT_HI", 0x4444_5555, at + 9)
    b.reads(["PSALT_HI", "PSALT_GEN", "OP_STATUS", "POL_OCCUPANCY", "CNT_REFUSE"], b.wnext)

    def check(result):
        b.check(reason_of(verdict_at(result, crossing)) == RSN_REFUSED, "crossing header not refused as stale")
        b.check(reason_of(verdict_at(result, crossing + 12)) == RSN_DETECTED, "next header not inserted")
        overflow = [record_fields(v) for v in records(result, REC_OVERFLOW)]
        b.check([f["cause"] for f in overflow] == [1], f"overflow records {overflow}")
        responses = [entry[2] for entry in result.axi if entry[0] == "B"]
        b.check(responses.count(2) == 2, f"write responses {responses}")
    b.checks.append(check)


def wsalt_boundary(b, threshold=20):
    b.note("a staged window salt takes effect at a window end while a prefix sends every cycle across it")
    setup(b, inc=40_000, window_ms=1, threshold=threshold)
    b.write("WSALT_LO", 0x89AB_CDEF, b.done)
    b.write("WSALT_HI", 0x0123_4567, b.done)
    staged = b.write("CTRL", 2, b.done)
    end = first_window_end(b.probe(b.done + 200), staged + 5)
    src = b.prefix()
    other = b.prefix()
    for offset in range(-12, 30):
        b.header(end + offset, (src if offset % 3 else other).desc())
    b.sw(OP_CMS_READ, src.key(), end + 40)
    b.sw_results(b.wnext + 14, counts=True)
    b.reads(["STATUS", "EPOCH"], b.rnext)

    def check(result):
        b.check(result.trace["wsalt_flip"] == [end], f"salt flips {result.trace['wsalt_flip']}")
    b.checks.append(check)


EDGE_REGISTERS = ("CNT_HEADERS", "CNT_CONFORM", "CNT_EXCEED", "CNT_INSERT", "CNT_RELEASE", "CNT_REFUSE",
                  "CNT_EVT_LOSS", "CNT_SCAN_WAIT", "CNT_TIME_STEP", "POL_OCCUPANCY")


def register_edges(b, cycles=3000, threshold=3, side=0):
    b.note("reads of every counter in the cycle before it changes and in the first cycle it shows the change")
    inc = 40_000
    setup(b, inc=inc, threshold=threshold, hold_ms=2, window_ms=3, scan_interval=8, detect_profile=1,
          profiles={1: {"rate": (2048, 13), "tolerance": 50_000, "action": 2}})
    start = b.done + 20
    b.time(start + cycles // 2, TIME_BASE_NS + (start + cycles // 2) * inc - 5_000_000, inc)
    first = b.prefix()
    pool = [first] + same_set(b, first, 5) + [b.prefix() for _ in range(10)]
    cycle = start
    while cycle < start + cycles:
        for _ in range(b.rng.randint(1, 30)):
            b.header(cycle, b.rng.choice(pool).desc(frame_len=b.rng.choice([64, 1500])))
            cycle += 1
        cycle += b.rng.choice([1, 2, 3, 8])
    b.ready(start + cycles // 3, event=0)
    b.ready(start + cycles // 3 + 600, event=1)
    for index in range(4):
        b.sw(OP_POL_INSERT, pool[b.rng.randrange(len(pool))].key(), start + 400 * index + 100, arg=1)

    # reads change nothing, so a probe without them gives the final change cycles
    changes = b.probe().trace["visible"]
    targets = []
    for name in EDGE_REGISTERS:
        seen = [c for c in changes.get(name, ()) if start <= c <= start + cycles]
        picks = seen[::max(1, len(seen) // 6)][:6]
        targets += [(c - 1 + ((index + side) % 2), name) for index, c in enumerate(picks)]
    taken = -10
    for at, name in sorted(targets):
        if at - taken >= 2 and at >= b.rnext:
            b.read(name, at)
            taken = at
    b.counters(start + cycles + 100)

    def check(result):
        read_cycles = {}
        for entry in result.axi:
            if entry[0] == "R":
                read_cycles.setdefault(entry[4], set()).add(entry[1] - 1)
        for name in EDGE_REGISTERS:
            seen = result.trace["visible"].get(name, ())
            hits = [c for c in seen if c in read_cycles.get(b.regs[name], set())
                    or c - 1 in read_cycles.get(b.regs[name], set())]
            b.check(hits, f"{name}: no read next to any of its {len(seen)} changes")
    b.checks.append(check)


def bucket_extremes(b):
    b.note("profiles at the ends of their ranges: zero-length frames, a cost equal to the tolerance, and a cost "
           "far beyond any tolerance")
    prof = b.prof
    last = prof.profiles - 1
    setup(b, inc=1_000, profiles={0: {"rate": (1, 0), "tolerance": 1, "action": 1},
                                  last: {"rate": (4095, 31), "tolerance": 0xFFFF_FFFF, "action": 3}})
    slow = b.prefix()
    fast = b.prefix(ipv4=False)
    exact = b.prefix()
    b.sw(OP_POL_INSERT, slow.key(), b.done, profile=last, static=True)
    b.sw(OP_POL_INSERT, fast.key(), b.done + 20, profile=0, static=True)
    b.configure(at=b.done + 40, profiles={1: {"rate": (2048, 8), "tolerance": 12_000, "action": 2}})
    b.sw(OP_POL_INSERT, exact.key(), b.done + 60, profile=1, static=True)
    start = b.done + 120
    cycle = start
    for length in (0, 1, 64, 1500, 9000, 65535, 0, 65535):
        for src in (slow, fast, exact):
            b.header(cycle, src.desc(frame_len=length))
            cycle += 1
    # 1,500 bytes at 8 ns a byte is exactly the tolerance, once per 12 us
    for index in range(30):
        b.header(cycle + 12 * index, exact.desc(frame_len=1500))
        b.header(cycle + 12 * index + 5, exact.desc(frame_len=1501))
    b.sw(OP_POL_READ, exact.key(), cycle + 400)
    b.sw_results(b.wnext + 14)
    b.counters(b.rnext + 2)

    def check(result):
        got = {reason_of(verdict_at(result, c)) for c in result.accepts}
        b.check(got == {RSN_CONFORM, RSN_EXCEED}, f"reasons {got}")
    b.checks.append(check)


def time_step_forward(b, threshold=4):
    b.note("the time bus jumps 20 ms forward and then moves by exactly the step limit while a listed prefix sends")
    inc = 40_000
    rate = (2048, 12)
    setup(b, inc=inc, threshold=threshold, window_ms=2, hold_ms=500, detect_profile=1,
          profiles={1: {"rate": rate, "tolerance": 100_000, "action": 2}})
    src = b.prefix()
    start = b.done + 20
    jump = start + 300
    b.time(jump, TIME_BASE_NS + jump * inc + 20_000_000, inc)
    limit = jump + 200
    at_limit = TIME_BASE_NS + limit * inc + 20_000_000
    b.time(limit, at_limit, 1_000_000)
    back = limit + 20
    at_back = at_limit + 20 * 1_000_000
    b.time(back, at_back, 1_000_001)
    calm = back + 3
    b.time(calm, at_back + 2 * 1_000_001 + inc, inc)
    for offset in range(0, 700, 2):
        b.header(start + offset, src.desc(frame_len=1000))
    b.counters(start + 760)
    b.reads(["MS_NOW", "EPOCH", "CNT_TIME_STEP"], b.rnext)

    def check(result):
        steps = result.trace["step"]
        b.check(jump in steps and back + 1 in steps, f"steps {steps}")
        b.check(not any(limit < c <= back for c in steps), "a move of exactly the step limit counted as a step")
        after = [reason_of(verdict_at(result, c)) for c in range(jump + 2, jump + 40, 2)]
        b.check(RSN_EXCEED in after, "the jump let every header conform")
    b.checks.append(check)


def verdict_backpressure(b, stall=200):
    b.note("verdict ready low for 200 cycles under full traffic: the input closes, reopens only once the verdict "
           "FIFO is empty, and the latency returns to 11")
    setup(b, inc=1_000, threshold=30)
    pool = [b.prefix() for _ in range(20)]
    start = b.done + 5
    for offset in range(1200):
        b.header(start + offset, b.rng.choice(pool).desc())
    b.ready(start + 300, verdict=0)
    b.ready(start + 300 + stall, verdict=1)
    b.ready(start + 700, verdict=0)
    b.ready(start + 701, verdict=1)
    b.counters(start + 1700)

    def check(result):
        gaps = [later - earlier for earlier, later in zip(result.accepts, result.accepts[1:]) if later - earlier > 1]
        b.check(len(gaps) >= 2, f"input did not close twice: {gaps}")
        last = [(v - a) for a, (v, _) in zip(result.accepts[-50:], result.verdicts[-50:])]
        b.check(set(last) == {11}, f"latency after the stalls {set(last)}")
    b.checks.append(check)


GENERATORS = {
    "prefix_stream": prefix_stream,
    "regmap": regmap,
    "random_traffic": random_traffic,
    "row_collision": row_collision,
    "full_set": full_set,
    "expired_beside_free": expired_beside_free,
    "burst_bound": burst_bound,
    "ipv6_direction": ipv6_direction,
    "hold_refresh": hold_refresh,
    "count_saturation": count_saturation,
    "window_rollover": window_rollover,
    "crossing_rollover": crossing_rollover,
    "sw_delete_in_flight": sw_delete_in_flight,
    "sw_shorten_hold": sw_shorten_hold,
    "profile_commit": profile_commit,
    "mode_change_mid_scan": mode_change_mid_scan,
    "time_wrap": time_wrap,
    "release_bound": release_bound,
    "starve_policing": starve_policing,
    "event_loss": event_loss,
    "reset_mid": reset_mid,
    "latency_trace": latency_trace,
    "same_set_storm": same_set_storm,
    "psalt_stale": psalt_stale,
    "wsalt_boundary": wsalt_boundary,
    "register_edges": register_edges,
    "bucket_extremes": bucket_extremes,
    "time_step_forward": time_step_forward,
    "verdict_backpressure": verdict_backpressure,
}

def policing_accuracy(b, factor=10):
    # imported on use because the accuracy script itself imports this module
    from vol_accuracy import policing_accuracy as generator
    generator(b, factor)


GENERATORS["policing_accuracy"] = policing_accuracy


def plan_case(b, case, **params):
    # imported on use because the test plan's generators import this module
    from vol_plan_cases import PLAN_GENERATORS
    PLAN_GENERATORS[case](b, **params)


GENERATORS["plan_case"] = plan_case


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
