from vol_params import (
    M32, M72, RSN_NOT_LISTED, RSN_CONFORM, RSN_EXCEED, RSN_DETECTED, RSN_REFUSED, ACT_PASS,
    REC_INSERT, REC_RELEASE, REC_OVERFLOW, CAUSE_INS_DETECTED, CAUSE_INS_SOFTWARE, CAUSE_REL_EXPIRY,
    CAUSE_REL_REUSE, CAUSE_REL_REPLACE, CAUSE_REL_DELETE, CAUSE_OVF_FULL, CAUSE_OVF_STALE,
    OP_POL_INSERT, OP_POL_DELETE, OP_POL_READ, OP_CMS_READ, RES_OK, RES_NOT_FOUND, RES_UPDATED, RES_FULL,
    RES_STALE,
)


class Item:
    def __init__(self, kind, cycle):
        self.kind = kind
        self.cycle = cycle
        self.records = []
        self.verdict = None
        self.conform = None
        self.occupancy_delta = 0
        self.refused = False
        self.store = False
        self.result = None


class Entry:
    __slots__ = ("valid", "static", "key", "profile", "expiry", "tat")

    def __init__(self):
        self.valid = False
        self.static = False
        self.key = 0
        self.profile = 0
        self.expiry = 0
        self.tat = 0

    def live(self, ms):
        if not self.valid:
            return False
        if self.static:
            return True
        diff = (self.expiry - ms) & M32
        return diff != 0 and not diff >> 31


class PolRow:
    __slots__ = ("ways", "ovf_valid", "ovf_stamp")

    def __init__(self, ways):
        self.ways = [Entry() for _ in range(ways)]
        self.ovf_valid = False
        self.ovf_stamp = 0


def record(kind, cause, way, profile, static, pol_set, key, value):
    return (kind | cause << 4 | way << 8 | (profile & 7) << 10 | int(static) << 13 | (pol_set & 0xFF) << 16
            | (key & M72) << 24 | (value & M32) << 96)


def costs_of(profile, length, now):
    """Bucket figures of one profile for a frame of length bytes at ns time now, in 1/256 ns."""
    mant, exp, tolerance, _ = profile
    cost = (length * mant << exp) >> 8
    tau = tolerance << 8
    now72 = (now << 8) & M72
    fits = cost <= tau
    limit = (now72 + tau - cost) & M72
    return cost, fits, limit, (now72 + cost) & M72, now72


class Tables:
    """Count-min sketch and policer table, changed by one item at a time in acceptance order."""

    def __init__(self, prof):
        self.prof = prof
        self.clear()

    def clear(self):
        prof = self.prof
        # contents before initialization are undefined, so start from values that differ from the empty ones
        self.stamp = [[0x55 & prof.stamp_mask] * prof.cms_depth for _ in range(prof.cms_rows)]
        self.count = [[0x1234 & prof.count_max] * prof.cms_depth for _ in range(prof.cms_rows)]
        self.pol = [PolRow(prof.pol_ways) for _ in range(prof.pol_sets)]
        for row in self.pol:
            for way, entry in enumerate(row.ways):
                entry.valid = True
                entry.key = 0xDEAD00 + way
        self.cms_writes = 0
        self.pol_writes = 0
        self.bucket_writes = 0

    # count-min sketch

    def overdue(self, item, index):
        return item.cur_old if index < item.sweep_pos else item.prev_old

    def cms_read(self, item, row, index):
        if self.stamp[row][index] != item.epoch_stamp or self.overdue(item, index):
            return 0
        return self.count[row][index]

    def cms_header(self, item):
        prof = self.prof
        counts = [self.cms_read(item, row, index) for row, index in enumerate(item.rows)]
        new = [min(count + item.incr, prof.count_max) for count in counts]
        for row, index in enumerate(item.rows):
            self.stamp[row][index] = item.epoch_stamp
            self.count[row][index] = new[row]
        self.cms_writes += 1
        threshold = item.cfg.threshold
        item.estimate = min(new)
        return all(count + item.incr >= threshold for count in counts)

    def cms_scan(self, item):
        prof = self.prof
        index = item.maint_index
        overdue = self.overdue(item, index)
        for row in range(prof.cms_rows):
            age = (item.epoch_stamp - self.stamp[row][index]) & prof.stamp_mask
            if (overdue or age >= prof.age_limit) and self.count[row][index] != 0:
                self.stamp[row][index] = item.epoch_stamp
                self.count[row][index] = 0
                self.cms_writes += 1

    # policer

    def find(self, row, key, ms, live):
        for way, entry in enumerate(row.ways):
            if entry.valid and entry.key == key and entry.live(ms) == live:
                return way
        return None

    def release(self, item, row, way, cause):
        entry = row.ways[way]
        item.records.append(record(REC_RELEASE, cause, way, entry.profile, entry.static, item.pol_set, entry.key,
                                   entry.expiry))

    def insert(self, item, row, key, profile, static, expiry, tat, cause, value):
        """Way choice of an insert with no live entry of its key. Returns the way, or None when refused."""
        ms = item.ms
        way = self.find(row, key, ms, False)
        if way is not None:
            self.release(item, row, way, CAUSE_REL_REUSE)
        else:
            way = next((w for w, entry in enumerate(row.ways) if not entry.valid), None)
            if way is None:
                way = next((w for w, entry in enumerate(row.ways) if not entry.static and not entry.live(ms)), None)
                if way is None:
                    return None
                self.release(item, row, way, CAUSE_REL_REPLACE)
            else:
                item.occupancy_delta += 1
        entry = row.ways[way]
        entry.valid = True
        entry.static = static
        entry.key = key
        entry.profile = profile
        entry.expiry = expiry
        entry.tat = tat
        item.records.append(record(REC_INSERT, cause, way, profile, static, item.pol_set, key, value))
        item.store = True
        self.pol_writes += 1
        return way

    def header(self, item, gen):
        prof = self.prof
        cfg = item.cfg
        row = self.pol[item.pol_set]
        ms = item.ms
        way = self.find(row, item.key, ms, True)
        if way is not None:
            entry = row.ways[way]
            profile = cfg.profiles[entry.profile]
            cost, fits, limit, now_plus_cost, now72 = costs_of(profile, item.length, item.now)
            if fits and max(entry.tat, now72) <= limit:
                entry.tat = (entry.tat + cost) & M72 if entry.tat >= now72 else now_plus_cost
                item.reason, item.action, item.conform = RSN_CONFORM, ACT_PASS, True
                self.bucket_writes += 1
                self.pol_writes += 1
            else:
                item.reason, item.action, item.conform = RSN_EXCEED, profile[3], False
                if not entry.static and 2 * ((entry.expiry - ms) & M32) < cfg.hold_ms:
                    entry.expiry = (ms + cfg.hold_ms) & M32
                    self.pol_writes += 1
            return

        cross = self.cms_header(item)
        if not cross:
            item.reason, item.action = RSN_NOT_LISTED, ACT_PASS
            return
        detect = cfg.detect_profile
        profile = cfg.profiles[detect]
        cost, fits, _, now_plus_cost, now72 = costs_of(profile, item.length, item.now)
        if item.gen != gen:
            item.records.append(record(REC_OVERFLOW, CAUSE_OVF_STALE, 0, detect, False, item.pol_set, item.key,
                                       item.estimate))
            item.reason, item.action, item.refused = RSN_REFUSED, ACT_PASS, True
            return
        way = self.insert(item, row, item.key, detect, False, (ms + cfg.hold_ms) & M32,
                          now_plus_cost if fits else now72, CAUSE_INS_DETECTED, item.estimate)
        if way is None:
            if not (row.ovf_valid and row.ovf_stamp == item.epoch_stamp):
                item.records.append(record(REC_OVERFLOW, CAUSE_OVF_FULL, 0, detect, False, item.pol_set, item.key,
                                           item.estimate))
                row.ovf_valid = True
                row.ovf_stamp = item.epoch_stamp
                self.pol_writes += 1
            item.reason, item.action, item.refused = RSN_REFUSED, ACT_PASS, True
            return
        item.reason, item.conform = RSN_DETECTED, fits
        item.action = ACT_PASS if fits else profile[3]
        if fits:
            self.bucket_writes += 1

    def software(self, item, gen):
        prof = self.prof
        op = item.op
        result = {"result": RES_OK, "way": 0, "set": 0, "valid": 0, "static": 0, "profile": 0, "expiry": 0,
                  "tat": 0, "counts": [0] * prof.cms_rows, "estimate": 0}
        item.result = result
        if op == OP_CMS_READ:
            counts = [self.cms_read(item, row, index) for row, index in enumerate(item.rows)]
            result["counts"] = counts
            result["estimate"] = min(counts)
            return
        row = self.pol[item.pol_set]
        result["set"] = item.pol_set
        ms = item.ms

        def report(way):
            entry = row.ways[way]
            result.update(way=way, valid=1, static=int(entry.static), profile=entry.profile,
                          expiry=entry.expiry, tat=entry.tat)

        if op == OP_POL_INSERT:
            hold = item.op_hold or item.cfg.hold_ms
            expiry = (ms + hold) & M32
            way = self.find(row, item.key, ms, True)
            if way is not None:
                entry = row.ways[way]
                entry.profile = item.op_profile
                entry.static = item.op_static
                entry.expiry = expiry
                item.store = True
                self.pol_writes += 1
                result["result"] = RES_UPDATED
                report(way)
                return
            if item.gen != gen:
                result["result"] = RES_STALE
                return
            way = self.insert(item, row, item.key, item.op_profile, item.op_static, expiry, (item.now << 8) & M72,
                              CAUSE_INS_SOFTWARE, 0)
            if way is None:
                result["result"] = RES_FULL
                item.refused = True
                return
            report(way)
        elif op == OP_POL_DELETE:
            way = next((w for w, entry in enumerate(row.ways) if entry.valid and entry.key == item.key), None)
            if way is None:
                result["result"] = RES_NOT_FOUND
                return
            report(way)
            self.release(item, row, way, CAUSE_REL_DELETE)
            row.ways[way].valid = False
            item.occupancy_delta -= 1
            self.pol_writes += 1
        elif op == OP_POL_READ:
            way = next((w for w, entry in enumerate(row.ways) if entry.valid and entry.key == item.key), None)
            if way is None:
                result["result"] = RES_NOT_FOUND
                return
            report(way)
        else:
            raise AssertionError(op)

    def scan(self, item):
        prof = self.prof
        self.cms_scan(item)
        if not item.scan_pol:
            return
        row = self.pol[item.maint_set]
        changed = False
        for way, entry in enumerate(row.ways):
            if entry.valid and not entry.static and not entry.live(item.ms):
                item.records.append(record(REC_RELEASE, CAUSE_REL_EXPIRY, way, entry.profile, False,
                                           item.maint_set, entry.key, entry.expiry))
                entry.valid = False
                item.occupancy_delta -= 1
                changed = True
        if row.ovf_valid and (item.epoch_stamp - row.ovf_stamp) & prof.stamp_mask >= prof.age_limit:
            row.ovf_valid = False
            changed = True
        if changed:
            self.pol_writes += 1

    def init(self, item):
        prof = self.prof
        index = item.maint_index
        for row in range(prof.cms_rows):
            self.stamp[row][index] = 0
            self.count[row][index] = 0
        if index < prof.pol_sets:
            self.pol[index] = PolRow(prof.pol_ways)

    def process(self, item, gen):
        if item.kind == "hdr":
            self.header(item, gen)
        elif item.kind == "sw":
            self.software(item, gen)
        elif item.kind == "scan":
            self.scan(item)
        else:
            self.init(item)

    def occupancy(self):
        return sum(entry.valid for row in self.pol for entry in row.ways)

