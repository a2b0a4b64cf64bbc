from shm_params import (
    RSN_COUNTED, RSN_UNTRACKED, RSN_NOT_COUNTED, RSN_LISTED, RSN_CROSSING, RSN_REFUSED, RSN_REPORTED,
    REC_INSERT, REC_RELEASE, REC_OVERFLOW,
    CAUSE_INS_CROSSING, CAUSE_INS_SOFTWARE, CAUSE_INS_RETRY,
    CAUSE_REL_EXPIRY, CAUSE_REL_REFRESH, CAUSE_REL_REPLACE, CAUSE_REL_DELETE,
    CAUSE_OVF_FULL, CAUSE_OVF_STALE,
    OP_BL_INSERT, OP_BL_DELETE, OP_BL_READ, OP_SK_INSERT, OP_SK_DELETE, OP_SK_READ,
    RES_OK, RES_NOT_FOUND, RES_EXISTS, RES_FULL, RES_STALE,
)

M32 = 0xFFFFFFFF

# activity of a slot saturates here
ACTIVITY_MAX = 3

# claim tag, the low fingerprint bits
CLAIM_TAG_BITS = 4

# slot fields
SLOT_FIELDS = 7
VALID, REPORTED, ACTIVITY, NEWEST, STAMP, FP, BITMAP = range(SLOT_FIELDS)
# blacklist entry fields
KEY, EXPIRY = 1, 2


def live(expiry, ms):
    diff = (expiry - ms) & M32
    return diff != 0 and diff < 0x80000000


def record_word(kind, cause, way, bl_set, key, expiry):
    return (
        (expiry & M32) << 96
        | (key & ((1 << 64) - 1)) << 32
        | (bl_set & 0xFFFF) << 16
        | (way & 3) << 8
        | (cause & 0xF) << 4
        | (kind & 0xF)
    )


class Item:
    __slots__ = (
        "kind", "cycle", "ms", "epoch", "bank", "cfg", "wsel", "gen", "sweep_pos", "cur_old", "prev_old",
        "seq", "desc", "op", "op_key", "op_arg", "op_bitmap", "scan_bl", "bl_ptr", "init_row",
        "key", "other_key", "counted", "sk_set", "fp", "bit", "admit", "bl_set", "bl_other_set", "worst",
        "reason", "block", "records", "result", "sk_write", "occupancy_delta", "verdict",
    )

    def __init__(self, kind, cycle):
        self.kind = kind
        self.cycle = cycle
        self.records = []
        self.result = None
        self.sk_write = False
        self.occupancy_delta = 0
        self.reason = None
        self.block = False
        self.verdict = None
        self.desc = None
        self.op = 0
        self.scan_bl = False
        self.counted = False


class Tables:
    """Sketch and blacklist contents, changed one item at a time in acceptance order."""

    def __init__(self, prof):
        self.prof = prof
        self.clear()

    def clear(self):
        prof = self.prof
        self.sk = [[[0] * SLOT_FIELDS for _ in range(prof.sk_ways)] for _ in range(prof.sk_sets)]
        # claim of each set as valid, tag
        self.claim = [[0, 0] for _ in range(prof.sk_sets)]
        self.bl = [[[0, 0, 0] for _ in range(prof.bl_ways)] for _ in range(prof.bl_sets)]
        self.occupancy = 0
        self.sketch_writes = 0

    # held slots

    def overdue(self, item, sk_set):
        return item.cur_old if sk_set < item.sweep_pos else item.prev_old

    def held_ways(self, item, row, sk_set):
        if self.overdue(item, sk_set):
            return [False] * len(row)
        stamp = item.epoch & 0xFF
        held = []
        for slot in row:
            age = (stamp - slot[STAMP]) & 0xFF
            held.append(bool(slot[VALID]) and (age == 0 or (bool(slot[REPORTED]) and age < 128)))
        return held

    def lookup(self, item, row):
        held = self.held_ways(item, row, item.sk_set)
        for way, slot in enumerate(row):
            if held[way] and slot[FP] == item.fp:
                return held, way
        return held, None

    @staticmethod
    def victim(row, held):
        """Way that a software insert miss takes: the lowest way not held, else the one with fewer ones."""
        for way in range(len(row)):
            if not held[way]:
                return way
        counts = [slot[BITMAP].bit_count() for slot in row]
        return 0 if counts[0] <= counts[1] else 1

    @staticmethod
    def claim_tag(fp):
        return fp & ((1 << CLAIM_TAG_BITS) - 1)

    def claims(self, item):
        valid, tag = self.claim[item.sk_set]
        return bool(valid) and tag == self.claim_tag(item.fp)

    @staticmethod
    def candidate(row, held, threshold):
        """Way that an admitted header miss takes and whether each way is established (None for a free way)."""
        for way in range(len(row)):
            if not held[way]:
                return way, None
        reported = [bool(slot[REPORTED]) for slot in row]
        if all(reported):
            return None, None
        counts = [slot[BITMAP].bit_count() for slot in row]
        established = [reported[w] or counts[w] >= threshold // 3 for w in range(2)]
        if reported[0] != reported[1]:
            way = 0 if reported[1] else 1
        elif established[0] != established[1]:
            way = 0 if established[1] else 1
        elif row[0][ACTIVITY] != row[1][ACTIVITY]:
            way = 0 if row[0][ACTIVITY] < row[1][ACTIVITY] else 1
        elif not established[0] and not row[0][ACTIVITY]:
            way = 1 if row[0][NEWEST] else 0
        else:
            way = 0 if counts[0] <= counts[1] else 1
        return way, established

    # blacklist insert with the precedence of the specification

    def bl_insert(self, item, key, bl_set, expiry, gen_now, cause, quiet):
        row = self.bl[bl_set]
        recs = item.records
        if item.gen != gen_now:
            if not quiet:
                recs.append(record_word(REC_OVERFLOW, CAUSE_OVF_STALE, 0, bl_set, key, expiry))
            return RES_STALE, 0
        for way, entry in enumerate(row):
            if entry[VALID] and entry[KEY] == key:
                if live(entry[EXPIRY], item.ms):
                    return RES_EXISTS, way
                recs.append(record_word(REC_RELEASE, CAUSE_REL_REFRESH, way, bl_set, key, entry[EXPIRY]))
                entry[EXPIRY] = expiry
                recs.append(record_word(REC_INSERT, cause, way, bl_set, key, expiry))
                return RES_OK, way
        for way, entry in enumerate(row):
            if not entry[VALID]:
                entry[VALID], entry[KEY], entry[EXPIRY] = 1, key, expiry
                self.occupancy += 1
                item.occupancy_delta += 1
                recs.append(record_word(REC_INSERT, cause, way, bl_set, key, expiry))
                return RES_OK, way
        for way, entry in enumerate(row):
            if not live(entry[EXPIRY], item.ms):
                recs.append(record_word(REC_RELEASE, CAUSE_REL_REPLACE, way, bl_set, entry[KEY], entry[EXPIRY]))
                entry[KEY], entry[EXPIRY] = key, expiry
                recs.append(record_word(REC_INSERT, cause, way, bl_set, key, expiry))
                return RES_OK, way
        if not quiet:
            recs.append(record_word(REC_OVERFLOW, CAUSE_OVF_FULL, 0, bl_set, key, expiry))
        return RES_FULL, 0

    def holds_live(self, bl_set, key, ms):
        for entry in self.bl[bl_set]:
            if entry[VALID] and entry[KEY] == key and live(entry[EXPIRY], ms):
                return True
        return False

    # the other key only looks up, so an entry made under the previous key mode keeps blocking
    def listed(self, item):
        return (self.holds_live(item.bl_set, item.key, item.ms)
                or self.holds_live(item.bl_other_set, item.other_key, item.ms))

    # headers

    def header(self, item, gen_now):
        cfg = item.cfg
        if self.listed(item):
            item.reason, item.block = RSN_LISTED, True
            return

        row = self.sk[item.sk_set]
        held, hit = self.lookup(item, row)
        bit = 1 << item.bit
        expiry = (item.ms + cfg.block_ms) & M32
        stamp = item.epoch & 0xFF

        # a header that is not counted only acts on a reported hit, so a refused source is blocked on every protocol
        if not item.counted and (hit is None or not row[hit][REPORTED]):
            item.reason = RSN_NOT_COUNTED
            return

        if hit is not None:
            slot = row[hit]
            if slot[REPORTED]:
                result, _ = self.bl_insert(item, item.key, item.bl_set, expiry, gen_now, CAUSE_INS_RETRY, True)
                if result == RES_OK:
                    slot[VALID] = 0
                    self.sk_written(item)
                    item.reason, item.block = RSN_CROSSING, True
                    return
                if slot[STAMP] != stamp:
                    slot[STAMP] = stamp
                    self.sk_written(item)
                item.reason, item.block = RSN_REPORTED, True
                return
            bitmap = slot[BITMAP] | bit
            if bitmap.bit_count() >= cfg.threshold:
                self.crossing(item, slot, bitmap, expiry, gen_now, bitmap != slot[BITMAP])
                return
            if bitmap != slot[BITMAP]:
                slot[BITMAP] = bitmap
                slot[ACTIVITY] = min(ACTIVITY_MAX, slot[ACTIVITY] + 1)
                self.sk_written(item)
            item.reason = RSN_COUNTED
            return

        way, established = None, None
        if item.admit or self.claims(item):
            way, established = self.candidate(row, held, cfg.threshold)
        if way is None:
            item.reason = RSN_UNTRACKED
            return
        free = established is None
        if not free and row[way][ACTIVITY]:
            # a header that only the claim admits waits beside an established way instead of spending the candidate
            if not item.admit and established[1 - way]:
                item.reason = RSN_UNTRACKED
                return
            if established[1 - way] and not established[way]:
                row[way][ACTIVITY] = 0
            else:
                row[way][ACTIVITY] -= 1
            self.claim[item.sk_set] = [1, self.claim_tag(item.fp)]
            self.sk_written(item)
            item.reason = RSN_UNTRACKED
            return

        other = row[1 - way]
        if free:
            other[ACTIVITY] = min(other[ACTIVITY], 1)
        elif other[ACTIVITY]:
            other[ACTIVITY] -= 1
        other[NEWEST] = 0
        self.claim[item.sk_set] = [0, 0]
        slot = row[way]
        # a new slot beside an active holder starts level with it
        start = 1 if free and held[1 - way] and other[ACTIVITY] else 0
        slot[VALID], slot[REPORTED], slot[ACTIVITY], slot[NEWEST] = 1, 0, start, 1
        slot[STAMP], slot[FP], slot[BITMAP] = stamp, item.fp, 0
        if bit.bit_count() >= cfg.threshold:
            self.crossing(item, slot, bit, expiry, gen_now, False)
            return
        slot[BITMAP] = bit
        self.sk_written(item)
        item.reason = RSN_COUNTED

    def crossing(self, item, slot, bitmap, expiry, gen_now, new_bit):
        result, _ = self.bl_insert(item, item.key, item.bl_set, expiry, gen_now, CAUSE_INS_CROSSING, False)
        if result == RES_OK:
            slot[VALID] = 0
            item.reason = RSN_CROSSING
        else:
            assert result != RES_EXISTS, "crossing header found its own live entry"
            if new_bit:
                slot[ACTIVITY] = min(ACTIVITY_MAX, slot[ACTIVITY] + 1)
            slot[BITMAP], slot[REPORTED] = bitmap, 1
            item.reason = RSN_REFUSED
        item.block = True
        self.sk_written(item)

    def sk_written(self, item):
        item.sk_write = True
        self.sketch_writes += 1

    # software table ops

    def software(self, item, gen_now):
        op = item.op
        res = {"result": RES_OK, "way": 0, "expiry": 0, "count": 0, "reported": 0, "stamp": 0, "bitmap": 0}
        if op in (OP_BL_INSERT, OP_BL_DELETE, OP_BL_READ):
            res["set"] = item.bl_set
            row = self.bl[item.bl_set]
            if op == OP_BL_INSERT:
                duration = item.op_arg if item.op_arg else item.cfg.block_ms
                expiry = (item.ms + duration) & M32
                res["result"], way = self.bl_insert(item, item.key, item.bl_set, expiry, gen_now,
                                                    CAUSE_INS_SOFTWARE, False)
                if res["result"] in (RES_OK, RES_EXISTS):
                    res["way"], res["expiry"] = way, row[way][EXPIRY]
            else:
                found = None
                for way, entry in enumerate(row):
                    if entry[VALID] and entry[KEY] == item.key:
                        found = way
                        break
                if found is None:
                    res["result"] = RES_NOT_FOUND
                elif op == OP_BL_DELETE:
                    entry = row[found]
                    res["way"], res["expiry"] = found, entry[EXPIRY]
                    item.records.append(record_word(REC_RELEASE, CAUSE_REL_DELETE, found, item.bl_set,
                                                    entry[KEY], entry[EXPIRY]))
                    entry[VALID] = 0
                    self.occupancy -= 1
                    item.occupancy_delta -= 1
                else:
                    res["way"], res["expiry"] = found, row[found][EXPIRY]
        else:
            res["set"] = item.sk_set
            row = self.sk[item.sk_set]
            held, hit = self.lookup(item, row)
            mask = (1 << self.prof.bm_bits) - 1
            if op == OP_SK_INSERT:
                if hit is not None:
                    slot = row[hit]
                    slot[BITMAP], slot[REPORTED], slot[STAMP] = item.op_bitmap & mask, 0, item.epoch & 0xFF
                    slot[ACTIVITY], slot[NEWEST] = 0, 0
                    res["way"] = hit
                else:
                    way = self.victim(row, held)
                    slot = row[way]
                    slot[VALID], slot[REPORTED], slot[ACTIVITY], slot[NEWEST] = 1, 0, 0, 0
                    slot[STAMP] = item.epoch & 0xFF
                    slot[FP], slot[BITMAP] = item.fp, item.op_bitmap & mask
                    res["way"] = way
                self.sk_written(item)
            elif hit is None:
                res["result"] = RES_NOT_FOUND
            elif op == OP_SK_DELETE:
                row[hit][VALID] = 0
                res["way"] = hit
                self.sk_written(item)
            else:
                slot = row[hit]
                res["way"], res["count"], res["reported"] = hit, slot[BITMAP].bit_count(), slot[REPORTED]
                res["stamp"], res["bitmap"] = slot[STAMP], slot[BITMAP]
        item.result = res

    # scan ops

    def scan(self, item):
        if item.scan_bl:
            row = self.bl[item.bl_ptr]
            for way, entry in enumerate(row):
                if entry[VALID] and not live(entry[EXPIRY], item.ms):
                    item.records.append(record_word(REC_RELEASE, CAUSE_REL_EXPIRY, way, item.bl_ptr,
                                                    entry[KEY], entry[EXPIRY]))
                    entry[VALID] = 0
                    self.occupancy -= 1
                    item.occupancy_delta -= 1
        row = self.sk[item.sweep_pos]
        stamp = item.epoch & 0xFF
        for slot in row:
            if slot[VALID] and (item.prev_old or ((stamp - slot[STAMP]) & 0xFF) >= 128):
                slot[VALID] = 0

    def process(self, item, gen_now):
        if item.kind == "hdr":
            self.header(item, gen_now)
        elif item.kind == "sw":
            self.software(item, gen_now)
        elif item.kind == "scan":
            self.scan(item)
        elif item.kind == "init":
            self.sk[item.init_row] = [[0] * SLOT_FIELDS for _ in range(self.prof.sk_ways)]
            self.claim[item.init_row] = [0, 0]
            if item.init_row < self.prof.bl_sets:
                self.bl[item.init_row] = [[0, 0, 0] for _ in range(self.prof.bl_ways)]


if __name__ == "__main__":
    import argparse
    import sys

    import selfcheck

    parser = argparse.ArgumentParser(description="transaction-level model of the block")
    parser.add_argument("--selfcheck", action="store_true", help="check every hash against galois and stop")
    parser.add_argument("--vectors", type=int, default=3000)
    arguments = parser.parse_args()
    if not arguments.selfcheck:
        parser.error("the model runs through dv/run_tests.py; only --selfcheck runs here")
    try:
        selfcheck.run(arguments.vectors)
    except selfcheck.SelfCheckError as error:
        print(f"self-check FAILED: {error}")
        sys.exit(1)
    print("self-check passed")
