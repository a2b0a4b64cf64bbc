from vol_params import (
    ACT_PASS, ACT_MARK, ACT_DROP, ACT_MIRROR, RSN_NOT_LISTED, RSN_CONFORM, RSN_EXCEED, RSN_DETECTED, RSN_REFUSED,
    REC_INSERT, REC_RELEASE, CAUSE_REL_EXPIRY, OP_POL_INSERT, OP_POL_DELETE, OP_POL_READ, OP_CMS_READ, RES_OK,
    RES_NOT_FOUND, RES_UPDATED,
)
from scenarios import (
    Prefix, mode_word, setup, same_set, insert_release_pairs, reason_of, action_of, verdict_at, records,
    record_fields, read_value,
)


class WriteProbe:
    """Table writes of every item from the model's write counts, and the counters holding a count at a cycle."""

    def __init__(self, tables, snapshot_at):
        self.tables = tables
        self.process = tables.process
        self.snapshot_at = snapshot_at
        self.counters = None
        self.items = []

    def __call__(self, item, gen):
        tables = self.tables
        if self.counters is None and item.cycle >= self.snapshot_at:
            self.counters = sum(1 for row in tables.count for count in row if count)
        cms = tables.cms_writes
        pol = tables.pol_writes
        self.process(item, gen)
        self.items.append((item.cycle, item.kind, tables.cms_writes - cms, tables.pol_writes - pol))


def quiet_scan(b, threshold=3, prefixes=12, passes=4):
    b.note("traffic leaves entries and counters behind, then no header and no software op for four sketch passes: "
           "only scan ops write, releasing every entry and retiring every counter")
    prof = b.prof
    interval = 4
    # 600 cycles a millisecond, so that two sketch passes fit in 64 windows as they do in real time
    setup(b, inc=1_667, window_ms=1, hold_ms=3, threshold=threshold, scan_interval=interval)
    detected = [b.prefix(ipv4=index % 3 != 0) for index in range(prefixes)]
    counted = [b.prefix() for _ in range(prefixes)]
    start = b.done + 10
    cycle = start
    for src in detected:
        for _ in range(threshold + 1):
            b.header(cycle, src.desc())
            cycle += 1
    for src in counted:
        b.header(cycle, src.desc())
        cycle += 2
    last = cycle - 2
    quiet = last + prof.pipe_last + 1
    quiet_end = quiet + passes * prof.cms_depth * interval + 2_000
    sticky_read = b.read("STICKY", quiet_end)
    b.reads(["CNT_RELEASE", "POL_OCCUPANCY", "CNT_SCAN_WAIT", "CNT_INSERT"], quiet_end)
    b.sw(OP_CMS_READ, counted[0].key(), b.rnext + 2)
    b.sw_results(b.wnext + 14, counts=True)
    b.sw(OP_POL_READ, detected[0].key(), b.rnext + 2)
    b.sw_results(b.wnext + 14)

    # a second model run with a probe on the tables gives the writes of every item
    model = b.model()
    probe = WriteProbe(model.tables, quiet)
    model.tables.process = probe
    model.run(b.stim.sorted_lines())

    def check(result):
        b.check(result.accepts[-1] == last, "headers accepted after the traffic phase")
        b.check(all(c >= quiet_end for c in result.trace["sw"]), "a software op ran in the quiet period")
        quiet_items = [entry for entry in probe.items if quiet <= entry[0] < quiet_end]
        kinds = {kind for _, kind, _, _ in quiet_items}
        b.check(kinds == {"scan"}, f"items other than scan ops in the quiet period: {kinds}")
        scans = [c for c, _, _, _ in quiet_items]
        gaps = {later - earlier for earlier, later in zip(scans, scans[1:])}
        b.check(gaps == {interval}, f"scan ops not at the programmed interval: gaps {sorted(gaps)}")
        b.check(len(scans) >= passes * prof.cms_depth, f"{len(scans)} scan ops, fewer than {passes} sketch passes")
        cms_writes = sum(entry[2] for entry in quiet_items)
        b.check(probe.counters and cms_writes == probe.counters,
                f"{cms_writes} counter writes by scan ops, {probe.counters} counters to retire")
        released = [record_fields(value) for value in records(result, REC_RELEASE)]
        pol_writes = sum(entry[3] for entry in quiet_items)
        sets = len({f["set"] for f in released})
        b.check(pol_writes == sets, f"{pol_writes} policer writes by scan ops, {sets} sets to release")
        inserted = [record_fields(value)["key"] for value in records(result, REC_INSERT)]
        b.check(len(inserted) >= prefixes - 2, f"only {len(inserted)} prefixes detected")
        b.check(sorted(f["key"] for f in released) == sorted(inserted)
                and {f["cause"] for f in released} == {CAUSE_REL_EXPIRY},
                "not every detected entry was released once by a scan op")
        release_cycles = [cycle for cycle, value in result.events if value & 0xF == REC_RELEASE]
        b.check(all(quiet <= cycle < quiet_end for cycle in release_cycles), "a release left outside the quiet period")
        b.check(read_value(result, sticky_read, b.regs["STICKY"]) & 2 == 0, "overdue flag set")
    b.checks.append(check)


def event_room(b, threshold=3, prefixes=80):
    b.note("the collector stalls while 80 prefixes are detected: 16 records lost, scan ops lose their policer part, "
           "a software op waits for event room, and a sticky clear in the cycle of the last loss keeps the flag")
    prof = b.prof
    setup(b, inc=40_000, threshold=threshold, hold_ms=100_000, scan_interval=4)
    b.ready(0, event=0)
    pool = [b.prefix() for _ in range(prefixes)]
    start = b.done + 10
    cycle = start
    for src in pool:
        for _ in range(threshold):
            b.header(cycle, src.desc())
            cycle += 1
        cycle += 1
    traffic_end = cycle
    resume = traffic_end + 400
    b.ready(resume, event=1)

    # register accesses and a policer read add no record, so the loss cycles of this probe stay
    lost = b.probe().trace["lost"]
    b.check(len(lost) == prefixes - prof.efifo_depth, f"{len(lost)} records lost in the probe")
    last_loss = lost[-1][0]
    b.check(last_loss >= b.wnext, "configuration writes still running at the last loss")
    b.write("STICKY", 1, last_loss)
    kept_read = b.read("STICKY", last_loss + 3)
    loss_read = b.read("CNT_EVT_LOSS", last_loss + 3)
    command = b.sw(OP_POL_READ, pool[0].key(), traffic_end + 40)

    # busy is read every other cycle around the op's injection, so its cycle shows at the port
    polls = [b.read("OP_STATUS", cycle) for cycle in range(resume + 20, resume + 60, 2)]
    b.sw_results(resume + 200)
    b.write("STICKY", 1, resume + 300)
    cleared_read = b.read("STICKY", resume + 303)
    b.reads(["CNT_EVT_LOSS", "CNT_INSERT", "OP_STATUS"], resume + 303)

    def check(result):
        b.check(result.trace["lost"] == lost, "loss cycles moved")
        b.check(read_value(result, kept_read, b.regs["STICKY"]) & 1 == 1,
                "a clear in the cycle of the last loss cleared the flag")
        b.check(read_value(result, loss_read, b.regs["CNT_EVT_LOSS"]) == prefixes - prof.efifo_depth, "loss count")
        b.check(read_value(result, cleared_read, b.regs["STICKY"]) & 1 == 0, "the later clear did not clear the flag")
        busy = [read_value(result, cycle, b.regs["OP_STATUS"]) & 1 for cycle in polls]
        b.check(busy[0] == 1 and busy[-1] == 0, f"busy reads {busy} do not bracket the op's completion")
        ops = [c for c in result.trace["sw"] if c > command]
        drained = resume + prof.efifo_depth - prof.efifo_maint_limit + 2
        b.check(ops and ops[0] >= drained,
                f"software op injected in cycle {ops[:1]}, before the FIFO drained to the maintenance limit")
        stalled = [entry for entry in result.trace["scan"] if traffic_end <= entry[0] < resume]
        b.check(stalled and all(entry[2] is None for entry in stalled),
                "a scan op kept its policer part while the event FIFO was full")
        b.check(any(entry[2] is not None for entry in result.trace["scan"] if entry[0] > drained),
                "scan ops did not regain their policer part")
    b.checks.append(check)


def commit_in_flight(b, commits=6, spacing=150):
    b.note("commits of a listed prefix's profile rate and action while it sends every cycle: every header follows "
           "the bank of its own acceptance cycle, including the eleven in flight at each flip")
    slow = (4095, 31)
    fast = (1, 0)
    settings = [(slow, ACT_DROP), (slow, ACT_MIRROR), (fast, ACT_MARK), (slow, ACT_MARK), (fast, ACT_DROP),
                (slow, ACT_DROP), (slow, ACT_MIRROR)]
    setup(b, inc=1_000, threshold=b.prof.count_max,
          profiles={1: {"rate": fast, "tolerance": 1_000_000, "action": ACT_MIRROR}})
    src = b.prefix()
    at = b.sw(OP_POL_INSERT, src.key(), b.done, profile=1, static=True)
    start = at + 40
    cycles = spacing * (commits + 1)
    for offset in range(cycles):
        b.header(start + offset, src.desc(frame_len=64))
    for index in range(commits):
        rate, action = settings[index]
        b.configure(at=start + spacing // 2 + spacing * index, profiles={1: {"rate": rate, "action": action}})
    b.counters(start + cycles + 30)

    def expected(setting):
        rate, action = setting
        return (RSN_CONFORM, ACT_PASS) if rate == fast else (RSN_EXCEED, action)

    def check(result):
        flips = [c for c in result.trace["commit"] if c > start]
        b.check(len(flips) == commits, f"{len(flips)} commits applied")
        bounds = [(start, (fast, ACT_MIRROR))] + [(flip + 1, settings[index]) for index, flip in enumerate(flips)]
        for flip in flips:
            in_flight = [c for c in result.accepts if flip - 10 <= c <= flip]
            b.check(len(in_flight) == 11, f"{len(in_flight)} headers in flight at the commit in {flip}")
        wrong = []
        for cycle in result.accepts:
            if cycle < start:
                continue
            setting = [entry for begin, entry in bounds if begin <= cycle][-1]
            verdict = verdict_at(result, cycle)
            if (reason_of(verdict), action_of(verdict)) != expected(setting):
                wrong.append(cycle)
        b.check(not wrong, f"headers that mix banks: {wrong[:5]}")
    b.checks.append(check)


def mode_commit_listed(b, old_threshold=10, new_threshold=8):
    b.note("a key-mode commit from IPv4 /32 to /24 keys mid sketch pass, while a listed prefix and a sibling in its "
           "/24 send every cycle: old-bank headers keep the /32 entry, new-bank headers count the /24 key from 1")
    prof = b.prof
    setup(b, inc=40_000, window_ms=4, hold_ms=6, threshold=old_threshold, scan_interval=4, detect_profile=1,
          profiles={1: {"rate": (1, 0), "tolerance": 1_000_000, "action": ACT_MIRROR}})
    listed = b.prefix(length=32)
    sibling = Prefix(b, (listed.addr & ~0xFF) | ((listed.addr + 1) & 0xFF), True, 32)
    short = {"v4_len": 24}
    b.check(listed.key(**short) == sibling.key(**short) and listed.key() != sibling.key(),
            "sibling outside the /24 of the listed prefix")
    start = b.done + 600
    cycles = 200
    sources = {}
    for offset in range(cycles):
        src = sibling if offset >= 20 and offset % 8 == 0 else listed
        sources[start + offset] = src
        b.header(start + offset, src.desc())
    flip = b.configure(at=start + 40, mode=mode_word(v4_len=24), threshold=new_threshold)
    tail = start + cycles + 6 * 25 + prof.pol_sets * 4 + 200
    b.counters(tail)

    def check(result):
        commits = [c for c in result.trace["commit"] if c > flip]
        b.check(commits and commits[0] in result.trace["window_end"], "the mode commit did not end a window")
        applied = commits[0]
        b.check(applied < start + cycles - 20, "the commit applied too late in the traffic")
        scans = [entry[1] for entry in result.trace["scan"] if entry[0] < applied]
        b.check(0 < scans[-1] < prof.cms_depth - 1, f"sweep pointer {scans[-1]} not mid-pass at the commit")
        in_flight = [c for c in result.accepts if applied - 10 <= c <= applied]
        b.check(len(in_flight) == 11, "the commit did not meet 11 headers in flight")
        old = [c for c in result.accepts if start <= c <= applied]
        new = [c for c in result.accepts if c > applied and c < start + cycles]
        got = [(sources[c] is listed, reason_of(verdict_at(result, c))) for c in old]
        detected = [index for index, (own, reason) in enumerate(got) if own and reason == RSN_DETECTED]
        b.check(len(detected) == 1, f"the /32 prefix detected {len(detected)} times before the commit")
        b.check(all(reason in (RSN_CONFORM, RSN_EXCEED) for own, reason in got[detected[0] + 1:] if own),
                "the /32 prefix left the list before the commit")
        b.check(all(reason == RSN_NOT_LISTED for own, reason in got if not own),
                "the sibling was listed under its /32 key")
        got = [reason_of(verdict_at(result, c)) for c in new]
        b.check(got[:new_threshold] == [RSN_NOT_LISTED] * (new_threshold - 1) + [RSN_DETECTED],
                f"the /24 key was not counted from 1 after the commit: {got[:new_threshold]}")
        b.check(all(reason in (RSN_CONFORM, RSN_EXCEED) for reason in got[new_threshold:]),
                "the /24 key left the list")
        inserted = [record_fields(value)["key"] for value in records(result, REC_INSERT)]
        b.check(inserted == [listed.key(), listed.key(**short)], "insert records")
        released = [(f["key"], f["cause"]) for f in map(record_fields, records(result, REC_RELEASE))]
        b.check((listed.key(), CAUSE_REL_EXPIRY) in released, "the /32 entry was not released after its hold")
    b.checks.append(check)


def random_ops_dense(b, cycles=12_000, prefixes=9, crowded=5, threshold=6):
    b.note("random traffic from nine prefixes, five of them in one policer set, with a software op on a traffic "
           "key every few dozen cycles, short holds and stalls on both streams")
    prof = b.prof
    setup(b, inc=40_000, threshold=threshold, window_ms=2, hold_ms=4, scan_interval=8, detect_profile=1,
          profiles={0: {"rate": (2048, 13), "tolerance": 60_000, "action": ACT_MARK},
                    1: {"rate": (3000, 12), "tolerance": 200_000, "action": ACT_MIRROR}})
    first = b.prefix()
    pool = [first] + same_set(b, first, crowded - 1) + [b.prefix(ipv4=index % 2 == 0)
                                                        for index in range(prefixes - crowded)]
    start = b.done + 10
    cycle = start
    end = start + cycles
    while cycle < end:
        for _ in range(b.rng.randint(1, 40)):
            b.header(cycle, b.rng.choice(pool).desc(frame_len=b.rng.choice([64, 512, 1500])))
            cycle += 1
        cycle += b.rng.choice([1, 1, 2, 4])
    for cycle in range(start + 300, end, 450):
        b.ready(cycle, verdict=0)
        b.ready(cycle + b.rng.randint(1, 12), verdict=1)
        b.ready(cycle + 200, event=0)
        b.ready(cycle + 200 + b.rng.randint(1, 20), event=1)
    ops = (OP_POL_INSERT, OP_POL_INSERT, OP_POL_DELETE, OP_POL_READ, OP_CMS_READ)
    cycle = start
    while cycle < end:
        op = b.rng.choice(ops)
        b.sw(op, b.rng.choice(pool).key(), cycle, arg=b.rng.choice([0, 1, 3]), profile=b.rng.randrange(2),
             static=b.rng.random() < 0.1)
        b.sw_results(b.wnext + 14, counts=op == OP_CMS_READ)
        cycle = max(b.wnext, b.rnext) + b.rng.randint(2, 20)
    b.counters(end + 300)

    def check(result):
        headers = {}
        for item in b.dense_items:
            if item.kind == "hdr":
                headers.setdefault(item.key, []).append(item.cycle)
        ops = [item for item in b.dense_items if item.kind == "sw"]
        b.check(len(ops) >= 150, f"{len(ops)} software ops")
        near = [item for item in ops if any(abs(c - item.cycle) <= prof.pipe_last for c in headers.get(item.key, ()))]
        b.check(len(near) >= len(ops) // 2, f"only {len(near)} of {len(ops)} ops meet a header of their key in flight")
        outcomes = {(item.op, item.result["result"]) for item in ops}
        b.check({(OP_POL_INSERT, RES_OK), (OP_POL_INSERT, RES_UPDATED), (OP_POL_DELETE, RES_OK),
                 (OP_POL_DELETE, RES_NOT_FOUND), (OP_POL_READ, RES_OK)} <= outcomes, f"op outcomes {outcomes}")
        seen = {reason_of(value) for _, value in result.verdicts}
        b.check({RSN_NOT_LISTED, RSN_CONFORM, RSN_EXCEED, RSN_DETECTED, RSN_REFUSED} <= seen,
                f"reasons {sorted(seen)}")
        b.check(not result.trace["lost"], "records lost, so inserts and releases cannot be paired")
        b.check(insert_release_pairs(result), "insert and release records do not pair")
    b.checks.append(check)

    model = b.model()
    model.keep_items = True
    b.dense_items = model.run(b.stim.sorted_lines()).items


def release_busy(b, interval=20, entries=32, run=15):
    b.note("software entries expire under runs of 15 headers with one free cycle between them at scan interval 20, "
           "the longest runs that the release premise allows")
    prof = b.prof
    inc = 40_000
    # holds of 40 to 43 ms outlast the inserts, so that every entry expires under traffic
    setup(b, inc=inc, scan_interval=interval, threshold=prof.count_max)
    keys = [b.prefix(ipv4=index % 2 == 0) for index in range(entries)]
    traffic = [b.prefix() for _ in range(16)]
    at = b.done
    for index, src in enumerate(keys):
        at = b.sw(OP_POL_INSERT, src.key(), at + 14, arg=40 + index % 4) + 1
    start = at + 20
    end = start + 45 * 25 + prof.pol_sets * interval + 400
    cycle = start
    while cycle < end:
        for offset in range(run):
            b.header(cycle + offset, b.rng.choice(traffic).desc())
        cycle += run + 1
    b.counters(end + 100)

    def check(result):
        accepted = set(result.accepts)
        longest = 0
        length = 0
        for cycle in range(start, end):
            length = length + 1 if cycle in accepted else 0
            longest = max(longest, length)
        b.check(longest == min(run, interval - 4), f"longest header run {longest} cycles")
        ticks = result.trace["tick"]
        visits = [(cycle, pol_set) for cycle, _, pol_set, _ in result.trace["scan"] if pol_set is not None]
        released = records(result, REC_RELEASE)
        b.check(len(released) == entries, f"{len(released)} of {entries} entries released")
        worst = 0
        for value in released:
            fields = record_fields(value)
            expired = ticks[fields["value"] - 1] + 1
            b.check(start <= expired, "an entry expired before the traffic")
            visit = next(cycle for cycle, visited in visits if visited == fields["set"] and cycle >= expired)
            worst = max(worst, visit + prof.record_stage - expired)
        bound = prof.pol_sets * interval + 23
        b.check(worst <= bound, f"worst release delay {worst} cycles, bound {bound}")
        b.check(result.trace["visible"].get("CNT_SCAN_WAIT"), "no scan op waited for a free cycle")
        b.note(f"worst release delay {worst} cycles, bound {bound}")
    b.checks.append(check)


PLAN_GENERATORS = {
    "quiet_scan": quiet_scan,
    "event_room": event_room,
    "commit_in_flight": commit_in_flight,
    "mode_commit_listed": mode_commit_listed,
    "random_ops_dense": random_ops_dense,
    "release_busy": release_busy,
}
