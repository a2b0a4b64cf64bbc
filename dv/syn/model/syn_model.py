from dataclasses import dataclass

import syn_sip
from cycle_parts import EventFifo, RegisterPort, ScanSchedule, StimulusIntake, TimeBase, VerdictPort
from syn_params import (
    PROFILES, M16, M32, ID_VALUE, REG, COUNTERS, DROP_COUNTERS, DROP_REASONS, REASONS,
    HANDSHAKE_MS_RESET, IDLE_MS_RESET, CLOSE_MS_RESET, GRACE_MS_RESET, SLOT_SEC_RESET, SCAN_INTERVAL_RESET,
    MSS_TABLE_RESET, SVC_ADVERTISE_RESET, MODE_LEARN, MODE_PROTECT, PROTO_TCP, FIN, SYN, RST, ACK,
    ROW_IN_SYN, ROW_IN_ACK, ROW_IN_RST, ROW_IN_OTHER, ROW_OUT_SYNACK, ROW_OUT_RST, ROW_OUT_OTHER, ROW_NONE,
    COL_NONE, ACT_PASS, ACT_DROP, ACT_SYNACK, ACT_OPEN, REC_INSERT, REC_RELEASE, INS_LEARNED, REL_CAUSES,
    ipv4_mapped, parse_desc, pack_verdict,
)
from syn_table import FlowTable, Outcome

# first cycle a register shows a change, counted from the S0 cycle of the item behind it
VISIBLE_HEADERS = 1
VISIBLE_S21 = 22

SHADOW_RANGES = {
    "HANDSHAKE_MS": (1, (1 << 31) - 1),
    "IDLE_MS": (1, (1 << 31) - 1),
    "CLOSE_MS": (1, (1 << 31) - 1),
    "GRACE_MS": (0, (1 << 31) - 1),
    "SLOT_SEC": (1, 64),
    "SCAN_INTERVAL": (4, 2048),
}
READ_ONLY = {"ID", "STATUS", "OP_STATUS", "OP_RES_VALUE", "OP_RES_EXPIRY", "OCCUPANCY", "MS_NOW", "SLOT_NOW"} | \
    set(COUNTERS) | set(DROP_COUNTERS) | {f"CNT_RELEASE{cause}" for cause in range(REL_CAUSES)}
WRITE_ONLY = {"CTRL", "KEY0", "KEY1", "KEY2", "KEY3"}
OP_CMD_FIELDS = 0x37
SVC_CTRL_FIELDS = 0xFF0F
SVC_ADVERTISE_FIELDS = 0xFFFFF


@dataclass
class Service:
    enable: bool
    mode: int
    ipv4: bool
    prefix_len: int
    prefix: int
    port_lo: int
    port_hi: int
    mss: int
    wscale: int

    def matches(self, addr, port, ipv4):
        if not self.enable or self.ipv4 != ipv4 or not self.port_lo <= port <= self.port_hi:
            return False
        width = 32 if ipv4 else 128
        mask = (1 << width) - 1
        shift = width - self.prefix_len
        return ((addr ^ self.prefix) & mask) >> shift == 0

    def match_fields(self):
        return self.enable, self.ipv4, self.prefix_len, self.prefix, self.port_lo, self.port_hi


class Bank:
    def __init__(self, shadow):
        self.services = []
        for index in range(16):
            ctrl = shadow[f"SVC_CTRL{index}"]
            ports = shadow[f"SVC_PORTS{index}"]
            advertise = shadow[f"SVC_ADVERTISE{index}"]
            prefix = sum(shadow[f"SVC_PREFIX{word}_{index}"] << (32 * word) for word in range(4))
            self.services.append(Service(bool(ctrl & 1), (ctrl >> 1) & 3, bool((ctrl >> 3) & 1), (ctrl >> 8) & 0xFF,
                                         prefix, ports & M16, ports >> 16, advertise & M16, (advertise >> 16) & 0xF))
        self.port_inside = sum(shadow[f"PORT_CLASS{index}"] << (32 * index) for index in range(8))
        self.mss_table = [shadow[f"MSS_TABLE{index}"] for index in range(8)]
        self.handshake_ms = shadow["HANDSHAKE_MS"]
        self.idle_ms = shadow["IDLE_MS"]
        self.close_ms = shadow["CLOSE_MS"]
        self.grace_ms = shadow["GRACE_MS"]
        self.slot_sec = shadow["SLOT_SEC"]
        self.scan_interval = shadow["SCAN_INTERVAL"]

    def inside(self, port):
        return port < 256 and bool((self.port_inside >> port) & 1)

    def service_for(self, addr, port, ipv4):
        for index, service in enumerate(self.services):
            if service.matches(addr, port, ipv4):
                return index
        return None


def grace_needed(old, new):
    """A commit starts the grace period when it puts a service into protect mode or changes the match
    fields of a service that is in protect mode afterwards."""
    for before, after in zip(old.services, new.services):
        changed = before.mode != MODE_PROTECT or before.match_fields() != after.match_fields()
        if after.mode == MODE_PROTECT and changed:
            return True
    return False


def reset_shadow():
    shadow = {"HANDSHAKE_MS": HANDSHAKE_MS_RESET, "IDLE_MS": IDLE_MS_RESET, "CLOSE_MS": CLOSE_MS_RESET,
              "GRACE_MS": GRACE_MS_RESET, "SLOT_SEC": SLOT_SEC_RESET, "SCAN_INTERVAL": SCAN_INTERVAL_RESET}
    for index in range(8):
        shadow[f"MSS_TABLE{index}"] = MSS_TABLE_RESET[index]
        shadow[f"PORT_CLASS{index}"] = 0
    for service in range(16):
        shadow[f"SVC_CTRL{service}"] = 0
        shadow[f"SVC_PORTS{service}"] = 0
        shadow[f"SVC_ADVERTISE{service}"] = SVC_ADVERTISE_RESET
        for word in range(4):
            shadow[f"SVC_PREFIX{word}_{service}"] = 0
    return shadow


class Info:
    """Classification of a header (S1, S2)."""
    __slots__ = ("row", "outbound", "spoofed", "lookup", "service", "mode", "learning", "fin", "ipv4", "seq",
                 "cookie_rx", "isn", "syn_cookie", "syn_options", "syn_sack", "adv_mss", "adv_wscale", "open_mss",
                 "ack_bearing", "mac_needed")


def mss_index(table, mss, present):
    if not present:
        return 0
    best = 0
    for index, value in enumerate(table):
        if value <= mss:
            best = index
    return best


def classify(desc, bank):
    info = Info()
    info.row = ROW_NONE
    info.outbound = 0
    info.spoofed = False
    info.lookup = False
    info.service = 0
    info.mode = 0
    info.learning = False
    info.fin = bool(desc.flags & FIN)
    info.ipv4 = desc.ipv4
    info.seq = desc.seq
    info.mac_needed = False
    if desc.protocol != PROTO_TCP or not desc.tcp_present:
        return info
    inside = bank.inside(desc.ingress_port)
    service = None
    if not inside:
        service = bank.service_for(desc.dst, desc.dst_port, desc.ipv4)
        if service is None and bank.service_for(desc.src, desc.src_port, desc.ipv4) is not None:
            info.spoofed = True
            info.service = bank.service_for(desc.src, desc.src_port, desc.ipv4)
            return info
        info.outbound = 0
    else:
        service = bank.service_for(desc.src, desc.src_port, desc.ipv4)
        info.outbound = 1
    if service is None:
        info.outbound = 0
        return info
    info.lookup = True
    info.service = service
    svc = bank.services[service]
    info.mode = svc.mode
    info.adv_mss = svc.mss
    info.adv_wscale = svc.wscale
    syn = bool(desc.flags & SYN)
    ack = bool(desc.flags & ACK)
    rst = bool(desc.flags & RST)
    info.ack_bearing = ack and not syn and not rst
    if info.outbound:
        info.row = ROW_OUT_RST if rst else ROW_OUT_SYNACK if syn and ack else ROW_OUT_OTHER
    else:
        info.row = (ROW_IN_RST if rst else ROW_IN_SYN if syn and not ack else ROW_IN_ACK if info.ack_bearing
                    else ROW_IN_OTHER)
    info.cookie_rx = (desc.ack - 1) & M32
    info.isn = (desc.seq - 1) & M32
    index = mss_index(bank.mss_table, desc.mss, desc.mss_present)
    wscale = min(desc.wscale, 14) if desc.wscale_present else 15
    info.syn_options = index << 5 | wscale << 1 | int(desc.sack_ok)
    info.syn_sack = int(desc.sack_ok)
    info.open_mss = bank.mss_table[(info.cookie_rx >> 28) & 7]
    info.mac_needed = not info.outbound and info.row in (ROW_IN_SYN, ROW_IN_ACK) and svc.mode == MODE_PROTECT
    return info


def flow_tuple(desc, outbound):
    src = ipv4_mapped(desc.src) if desc.ipv4 else desc.src
    dst = ipv4_mapped(desc.dst) if desc.ipv4 else desc.dst
    if outbound:
        return dst, src, desc.dst_port, desc.src_port
    return src, dst, desc.src_port, desc.dst_port


def make_cookie(key, tup, isn, options, slot):
    mac = syn_sip.mac(key, tup, isn, options, slot)
    return (slot & 1) << 31 | options << 23 | (mac & 0x7FFFFF)


def cookie_valid(key, tup, cookie, isn, slot):
    """Checks an ACK's cookie against the slot its parity names, current or previous."""
    mac_slot = slot if (cookie >> 31) == (slot & 1) else (slot - 1) & M32
    mac = syn_sip.mac(key, tup, isn, (cookie >> 23) & 0xFF, mac_slot)
    return (mac & 0x7FFFFF) == (cookie & 0x7FFFFF)


@dataclass
class SwCmd:
    op: int
    learned: bool
    ipv4: bool
    value: int
    client: int
    server: int
    client_port: int
    server_port: int


class Item:
    def __init__(self, kind, cycle):
        self.kind = kind
        self.cycle = cycle
        self.outcome = None
        self.worst = 0
        self.maint_pos = 0
        self.clear = False
        self.seq = 0
        self.desc = None
        self.info = None
        self.sw = None
        self.verdict = None


class Result:
    def __init__(self):
        self.accepts = []
        self.verdicts = []
        self.verdict_items = []
        self.events = []
        self.event_items = []
        self.axi = []
        self.items = []
        self.lost = []
        self.trace = {"tick": [], "step": [], "commit": [], "slot": [], "grace": [], "scan": [], "sw": [],
                      "reset": [], "key": [], "clear": []}
        self.end = None


class CycleModel(StimulusIntake):
    def __init__(self, prof):
        if isinstance(prof, str):
            prof = PROFILES[prof]
        self.prof = prof
        self.regname = {addr: name for name, addr in REG.items()}
        self.table = FlowTable(prof)

    # reset

    def reset(self, first_cycle):
        self.base = first_cycle
        self.table.clear()
        self.pipe = {}
        self.verdict_port = VerdictPort(self.prof.vfifo_depth)
        self.efifo = EventFifo(self.prof.efifo_depth)
        self.seq = 0

        self.shadow = reset_shadow()
        self.banks = [Bank(self.shadow), Bank(self.shadow)]
        self.active = 0
        self.commit_pending = False
        self.commit_from = 0
        self.commit_bank = None
        self.key_shadow = [0, 0, 0, 0]
        self.key = 0
        self.key_history = [(first_cycle, 0)]

        self.op_regs = {name: 0 for name in ("OP_PORTS", "OP_VALUE")}
        for index in range(4):
            self.op_regs[f"OP_CLIENT{index}"] = 0
            self.op_regs[f"OP_SERVER{index}"] = 0
        self.op_cmd = 0
        self.op_pending = False
        self.op_busy = False
        self.op_operands = None
        self.op_done = 0
        self.op_response = {"result": 0, "subtable": 0, "set": 0, "way": 0, "entry": None}

        self.counters = {name: 0 for name in COUNTERS + DROP_COUNTERS}
        for cause in range(REL_CAUSES):
            self.counters[f"CNT_RELEASE{cause}"] = 0
        self.occupancy = 0
        self.sticky = 0
        self.landing = {}

        self.time_base = TimeBase(self.prof.ns_per_ms, self.prof.step_limit_ns)
        self.slot = 0
        self.slot_ms = 0
        self.slot_len = SLOT_SEC_RESET
        self.grace_left = 0

        self.scan = ScanSchedule(self.prof.scan_gap, self.prof.scan_pending_max)
        self.scan_pos = 0
        self.clear_requested = False
        self.clear_running = False

        self.port = RegisterPort()

    # registers

    def status_word(self, cycle):
        done = (cycle - self.base) >= self.prof.init_done_cycle
        return (int(done) | self.commit_pending << 1 | self.op_busy << 2 | self.active << 3
                | (self.grace_left > 0) << 4 | (self.clear_requested or self.clear_running) << 5)

    def op_status_word(self):
        response = self.op_response
        entry = response["entry"]
        word = self.op_busy | self.op_done << 1 | response["result"] << 4 | response["subtable"] << 8
        word |= response["way"] << 10 | (response["set"] & 0x3FF) << 16
        if entry is not None:
            word |= (entry.valid << 26 | entry.learned << 27 | entry.phase << 28 | entry.fin_in << 30
                     | entry.fin_out << 31)
        return word

    def read_register(self, addr, cycle):
        name = self.regname.get(addr)
        if name is None:
            return 2, 0
        entry = self.op_response["entry"]
        if name == "ID":
            value = ID_VALUE
        elif name == "STATUS":
            value = self.status_word(cycle)
        elif name == "STICKY":
            value = self.sticky
        elif name in WRITE_ONLY:
            value = 0
        elif name in self.shadow:
            value = self.shadow[name]
        elif name in self.op_regs:
            value = self.op_regs[name]
        elif name == "OP_CMD":
            value = self.op_cmd
        elif name == "OP_STATUS":
            value = self.op_status_word()
        elif name == "OP_RES_VALUE":
            value = entry.value if entry is not None else 0
        elif name == "OP_RES_EXPIRY":
            value = entry.expiry if entry is not None else 0
        elif name in self.counters:
            value = self.counters[name]
        elif name == "OCCUPANCY":
            value = self.occupancy
        elif name == "MS_NOW":
            value = self.time_base.ms
        elif name == "SLOT_NOW":
            value = self.slot
        else:
            raise AssertionError(name)
        return 0, value & M32

    def count(self, name, visible, delta=1):
        self.landing.setdefault(visible, []).append((name, delta))

    def land(self, cycle):
        mask = self.prof.count_mask
        for name, delta in self.landing.pop(cycle, ()):
            if name == "OCCUPANCY":
                self.occupancy += delta
            elif name == "OP_RESULT":
                self.op_response = delta
                self.op_done = 1
                self.op_busy = False
            else:
                self.counters[name] = (self.counters[name] + delta) & mask

    def decide_write(self, addr, data, strb, cycle):
        name = self.regname.get(addr)
        if strb != 0xF or name is None or name in READ_ONLY:
            return 2, None
        data &= M32
        if name == "STICKY":
            return 0, ("sticky", data & 7)
        if name == "CTRL":
            if data & 1 and self.commit_pending:
                return 2, None
            return 0, ("ctrl", data & 7, self.key_allowed(cycle))
        if name in SHADOW_RANGES:
            low, high = SHADOW_RANGES[name]
            if not low <= data <= high:
                return 2, None
        elif name.startswith("MSS_TABLE"):
            data &= M16
        elif name.startswith("SVC_CTRL"):
            mode = (data >> 1) & 3
            length = (data >> 8) & 0xFF
            if mode == 3 or length > (32 if (data >> 3) & 1 else 128):
                return 2, None
            data &= SVC_CTRL_FIELDS
        elif name.startswith("SVC_ADVERTISE"):
            if (data >> 16) & 0xF > 14:
                return 2, None
            data &= SVC_ADVERTISE_FIELDS
        elif name.startswith("KEY"):
            return 0, ("key", int(name[3]), data)
        elif name == "OP_CMD":
            if self.op_busy or not 1 <= data & 7 <= 3:
                return 2, None
            return 0, ("opcmd", data & OP_CMD_FIELDS)
        return 0, ("reg", name, data)

    def apply_write(self, cycle, action):
        kind = action[0]
        if kind == "sticky":
            self.sticky &= ~action[1]
        elif kind == "ctrl":
            if action[1] & 1:
                self.commit_pending = True
                self.commit_from = cycle + 1
                self.commit_bank = Bank(self.shadow)
            if action[1] & 2:
                if action[2]:
                    self.key = sum(word << (32 * index) for index, word in enumerate(self.key_shadow))
                    self.key_history.append((cycle + 1, self.key))
                    self.res.trace["key"].append((cycle, True))
                else:
                    self.sticky |= 4
                    self.res.trace["key"].append((cycle, False))
            if action[1] & 4:
                self.clear_requested = True
                self.res.trace["clear"].append(cycle)
        elif kind == "key":
            self.key_shadow[action[1]] = action[2]
        elif kind == "opcmd":
            data = action[1]
            self.op_cmd = data
            regs = self.op_regs
            ipv4 = bool((data >> 5) & 1)
            client = sum(regs[f"OP_CLIENT{index}"] << (32 * index) for index in range(4))
            server = sum(regs[f"OP_SERVER{index}"] << (32 * index) for index in range(4))
            if ipv4:
                client = ipv4_mapped(client)
                server = ipv4_mapped(server)
            self.op_operands = SwCmd(data & 7, bool((data >> 4) & 1), ipv4, regs["OP_VALUE"], client, server,
                                     regs["OP_PORTS"] & M16, regs["OP_PORTS"] >> 16)
            self.op_pending = True
            self.op_busy = True
            self.op_done = 0
        elif kind == "reg":
            name = action[1]
            if name in self.shadow:
                self.shadow[name] = action[2]
            else:
                self.op_regs[name] = action[2]

    def in_flight(self, cycle, bank):
        return any((cycle - d) in self.pipe and self.pipe[cycle - d].bank == bank
                   for d in range(1, self.prof.bank_stages + 1))

    def key_allowed(self, cycle):
        """A key commit needs every enabled service in bypass, an empty table and nothing that could
        still insert: no commit pending, no software op busy, no item of the other bank in flight."""
        bank = self.banks[self.active]
        quiet = all(not svc.enable or svc.mode == 0 for svc in bank.services)
        return (quiet and self.occupancy == 0 and not self.commit_pending and not self.op_busy
                and not self.in_flight(cycle, 1 - self.active))

    def key_at(self, cycle):
        key = 0
        for start, value in self.key_history:
            if start <= cycle:
                key = value
        return key

    # items

    def new_item(self, kind, cycle):
        item = Item(kind, cycle)
        item.ms = self.time_base.ms
        item.slot = self.slot
        item.bank = self.active
        item.grace = self.grace_left > 0
        return item

    def commit_item(self, item):
        """S1 to S20 of one item, in item order."""
        bank = self.banks[item.bank]
        table = self.table
        if item.kind == "hdr":
            desc = parse_desc(item.desc)
            item.info = info = classify(desc, bank)
            if not info.lookup:
                outcome = Outcome()
                if info.spoofed:
                    outcome.verdict(ACT_DROP, "spoofed")
                else:
                    outcome.verdict(ACT_PASS, "unprotected")
                outcome.column = COL_NONE
                item.outcome = outcome
            else:
                key = self.key_at(item.cycle)
                info.learning = info.mode == MODE_LEARN or (info.mode == MODE_PROTECT and item.grace)
                item.tuple = flow_tuple(desc, info.outbound)
                item.flow_hash = syn_sip.flow_hash(key, item.tuple)
                info.syn_cookie = make_cookie(key, item.tuple, info.seq, info.syn_options, item.slot)
                item.cookie_valid = info.mac_needed and info.row == ROW_IN_ACK and cookie_valid(
                    key, item.tuple, info.cookie_rx, info.isn, item.slot)
                item.outcome = table.header(item, bank)
            outcome = item.outcome
            item.verdict = pack_verdict(outcome.value, outcome.mss, outcome.wscale, outcome.sack, info.outbound,
                                        outcome.action, outcome.reason, info.row if info.lookup else ROW_NONE,
                                        outcome.column, info.service if (info.lookup or info.spoofed) else 0,
                                        item.seq)
        elif item.kind == "sw":
            key = self.key_at(item.cycle)
            cmd = item.sw
            item.tuple = (cmd.client, cmd.server, cmd.client_port, cmd.server_port)
            item.flow_hash = syn_sip.flow_hash(key, item.tuple)
            item.outcome = table.software(item, bank)
        elif item.kind == "scan":
            item.outcome = table.scan(item)
        else:
            item.outcome = table.init(item)
        self.count_item(item)

    def count_item(self, item):
        outcome = item.outcome
        visible = item.cycle + VISIBLE_S21
        for value in outcome.records:
            kind = value & 0xF
            cause = (value >> 4) & 0xF
            if kind == REC_RELEASE:
                self.count(f"CNT_RELEASE{cause}", visible)
            elif kind == REC_INSERT and cause == INS_LEARNED:
                self.count("CNT_LEARNED", visible)
        if outcome.refused:
            self.count("CNT_REFUSED", visible)
        if outcome.occupancy:
            self.count("OCCUPANCY", visible, outcome.occupancy)
        if item.kind == "sw":
            self.count("OP_RESULT", visible, outcome.response)
        if item.kind != "hdr":
            return
        action = outcome.action
        reason = REASONS[outcome.reason]
        if action == ACT_SYNACK:
            self.count("CNT_COOKIES_SENT", visible)
        if action == ACT_OPEN:
            self.count("CNT_OPENED", visible)
        if reason == "established":
            self.count("CNT_ESTABLISHED", visible)
        if reason in ("cookie valid", "open again", "reused", "table full"):
            self.count("CNT_COOKIES_VALID", visible)
        if reason in ("bad cookie", "grace pass") or (
                reason == "opening" and item.info.row == ROW_IN_ACK and item.info.mode == MODE_PROTECT):
            self.count("CNT_COOKIES_FAILED", visible)
        if action == ACT_DROP:
            self.count(DROP_COUNTERS[DROP_REASONS.index(reason)], visible)

    # main loop

    def run(self, lines, end=None, hook=None):
        """Runs the stimulus. hook(model, cycle), when given, is called at the start of every cycle and may
        add stimulus lines for that cycle or later through add_line."""
        prof = self.prof
        self.parse(lines)
        if end is None:
            end = self.end_line
        auto_end = end is None
        res = Result()
        self.res = res
        self.reset(0)
        segment = 0
        desc_ready = 0
        quiet_since = None
        pipe = self.pipe
        cycle = 0
        limit = end if not auto_end else None
        while limit is None or cycle <= limit:
            if hook is not None:
                hook(self, cycle)
            vready, eready = self.ready_levels(cycle)
            time_ns = self.time_at(cycle)

            # reset
            if self.resets and self.resets[0][0] <= cycle:
                start, length = self.resets[0]
                if cycle == start:
                    res.trace["reset"].append(cycle)
                    segment += 1
                    self.drop_before(segment)
                    self.port.hold_off()
                    desc_ready = 0
                if cycle == start + length - 1:
                    self.resets.pop(0)
                    self.reset(cycle + 1)
                    pipe = self.pipe
                cycle += 1
                continue

            k = cycle - self.base
            init_done = k >= prof.init_done_cycle
            vstart = self.verdict_port.begin_cycle()
            estart = self.efifo.begin_cycle()
            sticky_set = 0
            if self.landing:
                self.land(cycle)

            # register read and write, decided with the state at the start of the cycle
            read_now, write_action = self.port.step(cycle, self.reads, self.writes, res.axi,
                                                    lambda addr: self.read_register(addr, cycle),
                                                    lambda addr, data, strb: self.decide_write(addr, data, strb, cycle))

            # time base
            tick, step = self.time_base.sample(time_ns)
            if step:
                self.count("CNT_TIME_STEP", cycle + 1)
                sticky_set |= 2
                res.trace["step"].append(cycle)

            # commit waits for the items of the bank it overwrites
            commit_apply = False
            if self.commit_pending and cycle >= self.commit_from:
                commit_apply = not self.in_flight(cycle, 1 - self.active)

            # S20 commit
            item = pipe.get(cycle - prof.commit_stage)
            if item is not None:
                self.commit_item(item)

            # S21 records into the event FIFO
            value = self.efifo.pop(eready)
            if value is not None:
                res.events.append((cycle, value))
            item = pipe.get(cycle - prof.record_stage)
            if item is not None:
                for value in self.efifo.push(item.outcome.records):
                    self.count("CNT_EVT_LOSS", item.cycle + VISIBLE_S21)
                    res.lost.append((cycle, value))
                    sticky_set |= 1

            # verdict port
            item = pipe.get(cycle - prof.verdict_latency)
            sent = self.verdict_port.step(item if item is not None and item.kind == "hdr" else None, vready)
            if sent is not None:
                self.emit_verdict(cycle, sent)

            # S0 arbitration
            injected = None
            scan_injected = False
            if k < prof.sets:
                injected = self.new_item("init", cycle)
                injected.maint_pos = k
            elif init_done:
                in_flight = sum(1 for d in range(1, prof.verdict_latency + 1)
                                if (cycle - d) in pipe and pipe[cycle - d].kind == "hdr")
                tready = (not self.verdict_port.hold) and vstart + in_flight < prof.vfifo_depth
                presented = self.desc_q and max(self.desc_q[0][0], desc_ready) <= cycle
                if tready and presented:
                    _, desc, _ = self.desc_q.popleft()
                    desc_ready = cycle + 1
                    injected = self.new_item("hdr", cycle)
                    injected.desc = desc
                    injected.seq = self.seq
                    injected.worst = prof.hdr_recs
                    self.seq = (self.seq + 1) & M16
                    res.accepts.append(cycle)
                    self.count("CNT_HEADERS", cycle + VISIBLE_HEADERS)
                else:
                    room = estart + sum(pipe[cycle - d].worst for d in range(1, prof.record_stage + 1)
                                        if (cycle - d) in pipe)
                    if self.op_pending and room + prof.sw_recs <= prof.maint_limit:
                        injected = self.new_item("sw", cycle)
                        injected.sw = self.op_operands
                        injected.worst = prof.sw_recs
                        self.op_pending = False
                        res.trace["sw"].append(cycle)
                    elif self.scan.ready(cycle) and room + prof.scan_recs <= prof.maint_limit:
                        injected = self.new_item("scan", cycle)
                        injected.maint_pos = self.scan_pos
                        if self.scan_pos == 0 and self.clear_requested:
                            self.clear_requested = False
                            self.clear_running = True
                        injected.clear = self.clear_running
                        injected.worst = prof.scan_recs
                        scan_injected = True
                        self.scan.taken(cycle)
                        res.trace["scan"].append((cycle, self.scan_pos, injected.clear))
            if injected is not None:
                pipe[cycle] = injected
                res.items.append(injected)

            # end of cycle: register read and write
            if read_now is not None:
                self.port.r_due = read_now
            if write_action is not None:
                self.apply_write(cycle, write_action)

            # end of cycle: millisecond clock, slot counter and grace timer
            self.time_base.end_cycle()
            if tick:
                res.trace["tick"].append(cycle)
                if self.slot_ms + 1 >= self.slot_len * 1000:
                    self.slot = (self.slot + 1) & M32
                    self.slot_ms = 0
                    self.slot_len = self.banks[self.active].slot_sec
                    res.trace["slot"].append(cycle)
                else:
                    self.slot_ms += 1
                if self.grace_left:
                    self.grace_left -= 1

            # end of cycle: scan position and timer
            if scan_injected:
                if self.scan_pos == prof.scan_ops - 1 and self.clear_running:
                    self.clear_running = False
                self.scan_pos = (self.scan_pos + 1) % prof.scan_ops
            if init_done and self.scan.end_cycle(self.banks[self.active].scan_interval, scan_injected):
                self.count("CNT_SCAN_WAIT", cycle + 1)

            # end of cycle: commit
            if commit_apply:
                old = self.banks[self.active]
                new = self.commit_bank
                self.banks[1 - self.active] = new
                self.active ^= 1
                self.commit_pending = False
                res.trace["commit"].append(cycle)
                if grace_needed(old, new):
                    self.grace_left = new.grace_ms
                    res.trace["grace"].append(cycle)

            self.sticky |= sticky_set
            self.verdict_port.end_cycle()

            old_cycle = cycle - prof.verdict_latency
            pipe.pop(old_cycle, None)

            if auto_end:
                busy = (any(item.kind in ("hdr", "sw") for item in pipe.values()) or len(self.verdict_port)
                        or (len(self.efifo) and eready) or self.desc_q or self.writes or self.reads
                        or self.port.busy or self.op_pending or self.op_busy
                        or self.resets or cycle < self.last_stim_cycle() or (hook is not None and hook.busy()))
                if busy:
                    quiet_since = None
                elif quiet_since is None:
                    quiet_since = cycle
                elif cycle - quiet_since >= 16:
                    break
            cycle += 1

        res.end = cycle if limit is None else min(cycle, limit)
        if self.desc_q or self.writes or self.reads:
            raise ValueError("stimulus left unpresented at the end of the run")
        return res

    def emit_verdict(self, cycle, item):
        self.res.verdicts.append((cycle, item.verdict))
        self.res.verdict_items.append((cycle, item))
