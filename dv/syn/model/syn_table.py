from syn_params import (
    M32, ACT_PASS, ACT_DROP, ACT_SYNACK, ACT_OPEN, ACT_ESTABLISH, ACT_FORWARD, ACT_RESET, RSN,
    ROW_IN_SYN, ROW_IN_ACK, ROW_IN_RST, ROW_IN_OTHER, ROW_OUT_SYNACK, ROW_OUT_RST, ROW_OUT_OTHER,
    COL_NO_ENTRY, COL_OPENING, COL_OPEN, COL_PASSTHRU, COL_CLOSING, MODE_PROTECT,
    PHASE_OPENING, PHASE_OPEN, PHASE_CLOSING, REC_INSERT, REC_RELEASE, REC_OVERFLOW,
    INS_COOKIE, INS_LEARNED, INS_SOFTWARE, REL_IDLE, REL_HANDSHAKE, REL_CLOSED, REL_CLIENT_RESET,
    REL_SERVER_RESET, REL_REUSE, REL_REPLACE, REL_SOFTWARE, REL_CLEAR,
    OP_INSERT, OP_DELETE, RES_OK, RES_NOT_FOUND, RES_UPDATED, RES_FULL,
    pack_record, pack_state,
)


def signed32(value):
    value &= M32
    return value - (1 << 32) if value >> 31 else value


def is_live(entry, now):
    return entry.valid and signed32(entry.expiry - now) > 0


class Entry:
    __slots__ = ("valid", "learned", "phase", "fin_in", "fin_out", "fp", "value", "expiry")

    def __init__(self, valid=0, learned=0, phase=0, fin_in=0, fin_out=0, fp=0, value=0, expiry=0):
        self.valid = valid
        self.learned = learned
        self.phase = phase
        self.fin_in = fin_in
        self.fin_out = fin_out
        self.fp = fp
        self.value = value
        self.expiry = expiry

    def copy(self):
        return Entry(self.valid, self.learned, self.phase, self.fin_in, self.fin_out, self.fp, self.value,
                     self.expiry)

    def same(self, other):
        return all(getattr(self, name) == getattr(other, name) for name in self.__slots__)

    def state(self, ipv4=0):
        return pack_state(self.phase, self.valid, self.fin_in, self.fin_out, self.learned, ipv4)


class Outcome:
    """What one item did: verdict fields, records, counts and software result."""

    def __init__(self):
        self.action = ACT_PASS
        self.reason = RSN["unprotected"]
        self.column = 7
        self.value = 0
        self.mss = 0
        self.wscale = 0
        self.sack = 0
        self.records = []
        self.occupancy = 0
        self.refused = False
        self.learned_insert = False
        self.by_rst = False
        self.response = None
        self.writes = 0

    def verdict(self, action, reason, value=0):
        self.action = action
        self.reason = RSN[reason]
        self.value = value & M32


class FlowTable:
    def __init__(self, prof):
        self.prof = prof
        self.clear()

    def clear(self):
        prof = self.prof
        self.rows = [[[Entry() for _ in range(prof.ways)] for _ in range(prof.sets)] for _ in range(prof.subtables)]
        self.last_overflow_ms = None

    def occupancy(self):
        return sum(entry.valid for table in self.rows for row in table for entry in row)

    def places(self, flow_hash):
        """(set, fingerprint) of the flow in every sub-table."""
        prof = self.prof
        bits = prof.set_bits
        out = []
        for sub in range(prof.subtables):
            low = flow_hash & ((1 << (bits * sub)) - 1)
            high = flow_hash >> (bits * (sub + 1))
            out.append(((flow_hash >> (bits * sub)) & prof.set_mask,
                        (low | high << (bits * sub)) & ((1 << prof.fp_bits) - 1)))
        return out

    def lookup(self, places, now):
        """The live way holding the flow, and its own valid but expired way, each (sub, set, way) or None."""
        live = None
        expired = None
        for sub, (set_index, fp) in enumerate(places):
            for way, entry in enumerate(self.rows[sub][set_index]):
                if not entry.valid or entry.fp != fp:
                    continue
                if is_live(entry, now):
                    if live is None:
                        live = (sub, set_index, way)
                elif expired is None:
                    expired = (sub, set_index, way)
        return live, expired

    def entry_at(self, place):
        sub, set_index, way = place
        return self.rows[sub][set_index][way]

    # records

    def release(self, out, place, cause, ms):
        entry = self.entry_at(place)
        sub, set_index, way = place
        out.records.append(pack_record(REC_RELEASE, cause, sub, way, set_index, entry.state(), ms, entry.fp,
                                       entry.value, entry.expiry))
        self.rows[sub][set_index][way] = Entry()
        out.occupancy -= 1
        out.writes += 1

    def store(self, out, place, entry, cause, ms, tup, ipv4):
        sub, set_index, way = place
        self.rows[sub][set_index][way] = entry
        out.records.append(pack_record(REC_INSERT, cause, sub, way, set_index, entry.state(int(ipv4)), ms, entry.fp,
                                       entry.value, entry.expiry, tup))
        out.occupancy += 1
        out.writes += 1

    def rewrite(self, out, place, entry):
        sub, set_index, way = place
        if not self.rows[sub][set_index][way].same(entry):
            out.writes += 1
        self.rows[sub][set_index][way] = entry

    def insert(self, out, places, own_expired, entry, cause, ms, now, tup, ipv4):
        """Insert rules of the flow table. Returns the place taken, or None when refused."""
        prof = self.prof
        if own_expired is not None:
            self.release(out, own_expired, REL_REUSE, ms)
            entry.fp = places[own_expired[0]][1]
            self.store(out, own_expired, entry, cause, ms, tup, ipv4)
            return own_expired
        best = None
        best_count = 0
        for sub, (set_index, _) in enumerate(places):
            count = sum(not is_live(way, now) for way in self.rows[sub][set_index])
            if count > best_count:
                best, best_count = sub, count
        if best is None:
            out.refused = True
            if self.last_overflow_ms != ms:
                self.last_overflow_ms = ms
                out.records.append(pack_record(REC_OVERFLOW, 0, state=int(ipv4) << 6, ms=ms, value=entry.value,
                                               tup=tup))
            return None
        set_index, fp = places[best]
        row = self.rows[best][set_index]
        free = [way for way in range(prof.ways) if not row[way].valid]
        if free:
            place = (best, set_index, free[0])
        else:
            way = next(way for way in range(prof.ways) if not is_live(row[way], now))
            place = (best, set_index, way)
            self.release(out, place, REL_REPLACE, ms)
        entry.fp = fp
        self.store(out, place, entry, cause, ms, tup, ipv4)
        return place

    # items

    def header(self, item, bank):
        """Decision of a protected header at the commit stage."""
        info = item.info
        now = item.ms
        out = Outcome()
        places = self.places(item.flow_hash)
        live, own_expired = self.lookup(places, now)
        entry = self.entry_at(live) if live is not None else None
        row = info.row
        protect = info.mode == MODE_PROTECT

        if entry is None:
            column = COL_NO_ENTRY
        elif entry.phase == PHASE_OPENING:
            column = COL_OPENING
        elif entry.phase == PHASE_CLOSING:
            column = COL_CLOSING
        else:
            column = COL_PASSTHRU if entry.learned else COL_OPEN
        out.column = column
        out.by_rst = column == COL_CLOSING and not (entry.fin_in and entry.fin_out)

        def as_kind(reason="tracked"):
            if entry.learned:
                out.verdict(ACT_PASS, reason)
            else:
                out.verdict(ACT_FORWARD, reason, entry.value)

        def synack(reason):
            out.verdict(ACT_SYNACK, reason, info.syn_cookie)
            out.mss = info.adv_mss
            out.wscale = info.adv_wscale
            out.sack = info.syn_sack

        def open_fields(reason):
            out.verdict(ACT_OPEN, reason, info.cookie_rx)
            out.mss = info.open_mss
            out.wscale = (info.cookie_rx >> 24) & 0xF
            out.sack = (info.cookie_rx >> 23) & 1

        def refresh(new, timeout):
            if signed32(new.expiry - now) < timeout - timeout // 8:
                new.expiry = (now + timeout) & M32

        def to_closing(new):
            new.phase = PHASE_CLOSING
            new.expiry = (now + bank.close_ms) & M32

        def fin(new, inbound):
            if info.fin:
                if inbound:
                    new.fin_in = 1
                else:
                    new.fin_out = 1
                if new.fin_in and new.fin_out:
                    to_closing(new)
                    return
            refresh(new, bank.idle_ms)

        def open_like(new):
            # the OPEN and PASSTHRU columns, on a copy of the entry
            if row == ROW_IN_ACK:
                as_kind()
                fin(new, True)
            elif row == ROW_IN_RST or row == ROW_OUT_RST:
                as_kind()
                to_closing(new)
            elif row == ROW_IN_OTHER:
                as_kind()
            elif row == ROW_OUT_SYNACK:
                if entry.learned:
                    out.verdict(ACT_PASS, "tracked")
                else:
                    out.verdict(ACT_ESTABLISH, "establish again", entry.value)
            elif row == ROW_OUT_OTHER:
                as_kind()
                fin(new, False)
            elif row == ROW_IN_SYN:
                as_kind("SYN on tracked")

        def reuse():
            self.release(out, live, REL_REUSE, item.ms)
            new = Entry(1, 0, PHASE_OPENING, 0, 0, places[live[0]][1], info.cookie_rx,
                        (now + bank.handshake_ms) & M32)
            self.store(out, live, new, INS_COOKIE, item.ms, item.tuple, info.ipv4)
            open_fields("reused")

        if column == COL_NO_ENTRY:
            if row == ROW_IN_SYN:
                if protect:
                    synack("cookie sent")
                else:
                    out.verdict(ACT_PASS, "untracked")
            elif row == ROW_IN_ACK:
                if not protect:
                    out.verdict(ACT_PASS, "untracked")
                elif item.cookie_valid:
                    new = Entry(1, 0, PHASE_OPENING, 0, 0, 0, info.cookie_rx, (now + bank.handshake_ms) & M32)
                    if self.insert(out, places, own_expired, new, INS_COOKIE, item.ms, now, item.tuple, info.ipv4):
                        open_fields("cookie valid")
                    else:
                        out.verdict(ACT_DROP, "table full")
                elif item.grace:
                    out.verdict(ACT_PASS, "grace pass")
                else:
                    out.verdict(ACT_DROP, "bad cookie")
            elif row == ROW_IN_RST:
                if protect:
                    out.verdict(ACT_DROP, "no flow")
                else:
                    out.verdict(ACT_PASS, "untracked")
            elif row == ROW_IN_OTHER:
                if protect:
                    out.verdict(ACT_DROP, "invalid")
                else:
                    out.verdict(ACT_PASS, "untracked")
            elif row == ROW_OUT_OTHER and info.learning and info.ack_bearing:
                new = Entry(1, 1, PHASE_OPEN, 0, 0, 0, 0, (now + bank.idle_ms) & M32)
                if self.insert(out, places, own_expired, new, INS_LEARNED, item.ms, now, item.tuple, info.ipv4):
                    out.learned_insert = True
                    out.verdict(ACT_PASS, "learned")
                else:
                    out.verdict(ACT_PASS, "learn refused")
            else:
                out.verdict(ACT_PASS, "untracked")
            return out

        if column == COL_OPENING:
            if row == ROW_IN_SYN:
                if protect:
                    synack("SYN on opening")
                else:
                    out.verdict(ACT_PASS, "untracked")
            elif row == ROW_IN_ACK and protect and item.cookie_valid:
                open_fields("open again")
                if info.cookie_rx != entry.value:
                    new = entry.copy()
                    new.value = info.cookie_rx
                    new.expiry = (now + bank.handshake_ms) & M32
                    self.rewrite(out, live, new)
            elif row == ROW_IN_RST:
                out.verdict(ACT_DROP, "client reset")
                self.release(out, live, REL_CLIENT_RESET, item.ms)
            elif row == ROW_OUT_SYNACK:
                offset = (info.seq - entry.value) & M32
                out.verdict(ACT_ESTABLISH, "established", offset)
                new = entry.copy()
                new.phase = PHASE_OPEN
                new.value = offset
                new.expiry = (now + bank.idle_ms) & M32
                self.rewrite(out, live, new)
            elif row == ROW_OUT_RST:
                out.verdict(ACT_RESET, "server reset", entry.value + 1)
                self.release(out, live, REL_SERVER_RESET, item.ms)
            else:
                out.verdict(ACT_DROP, "opening")
            return out

        if column in (COL_OPEN, COL_PASSTHRU):
            new = entry.copy()
            open_like(new)
            self.rewrite(out, live, new)
            return out

        # CLOSING, either by FIN in both directions or by an RST
        by_rst = out.by_rst
        if row == ROW_IN_SYN:
            if protect:
                synack("SYN on closing")
            else:
                as_kind("SYN on tracked")
        elif row == ROW_IN_ACK and protect and item.cookie_valid:
            reuse()
        elif by_rst and row not in (ROW_IN_RST, ROW_OUT_RST):
            new = entry.copy()
            new.phase = PHASE_OPEN
            new.expiry = (now + bank.idle_ms) & M32
            open_like(new)
            self.rewrite(out, live, new)
        else:
            as_kind()
            new = entry.copy()
            refresh(new, bank.close_ms)
            self.rewrite(out, live, new)
        return out

    def software(self, item, bank):
        now = item.ms
        out = Outcome()
        cmd = item.sw
        places = self.places(item.flow_hash)
        live, own_expired = self.lookup(places, now)
        entry = self.entry_at(live) if live is not None else None
        response = {"result": RES_NOT_FOUND, "subtable": 0, "set": 0, "way": 0, "entry": Entry()}
        if cmd.op == OP_INSERT:
            new = Entry(1, int(cmd.learned), PHASE_OPEN, 0, 0, 0, 0 if cmd.learned else cmd.value,
                        (now + bank.idle_ms) & M32)
            if entry is not None:
                new.fp = entry.fp
                self.rewrite(out, live, new)
                place = live
                response["result"] = RES_UPDATED
            else:
                place = self.insert(out, places, own_expired, new, INS_SOFTWARE, item.ms, now, item.tuple, cmd.ipv4)
                response["result"] = RES_OK if place is not None else RES_FULL
            if place is not None:
                response.update(subtable=place[0], set=place[1], way=place[2], entry=new.copy())
        elif entry is not None:
            response.update(result=RES_OK, subtable=live[0], set=live[1], way=live[2], entry=entry.copy())
            if cmd.op == OP_DELETE:
                self.release(out, live, REL_SOFTWARE, item.ms)
        out.response = response
        return out

    def scan(self, item):
        out = Outcome()
        prof = self.prof
        sub = item.maint_pos >> prof.set_bits
        set_index = item.maint_pos & prof.set_mask
        for way, entry in enumerate(self.rows[sub][set_index]):
            if not entry.valid:
                continue
            if item.clear:
                cause = REL_CLEAR
            elif is_live(entry, item.ms):
                continue
            elif entry.phase == PHASE_OPENING:
                cause = REL_HANDSHAKE
            elif entry.phase == PHASE_CLOSING:
                cause = REL_CLOSED
            else:
                cause = REL_IDLE
            self.release(out, (sub, set_index, way), cause, item.ms)
        return out

    def init(self, item):
        prof = self.prof
        for sub in range(prof.subtables):
            self.rows[sub][item.maint_pos & prof.set_mask] = [Entry() for _ in range(prof.ways)]
        return Outcome()
