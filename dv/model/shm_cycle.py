import os
import sys
from collections import deque

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from cycle_parts import (  # noqa: E402
    EventFifo, RegisterPort, ScanSchedule, StimulusIntake, TimeBase, VerdictPort,
)
from shm_params import (  # noqa: E402
    PROFILES, REG, REG_NAME, ID_VALUE, FIELD_PORT, FIELD_PAIR, PORT_PROTOCOLS, REC_INSERT,
)
from shm_model import Item, Tables, M32  # noqa: E402


READ_ONLY = {
    "ID", "STATUS", "ACTIVE_MODE", "ACTIVE_WINDOW_MS", "ACTIVE_THRESHOLD", "ACTIVE_BLOCK_MS",
    "ACTIVE_SCAN_INTERVAL", "BSALT_GEN", "OP_STATUS", "OP_RES_EXPIRY", "OP_RES_SLOT",
    "OP_RES_BITMAP0", "OP_RES_BITMAP1", "OP_RES_BITMAP2", "OP_RES_BITMAP3",
    "CNT_HEADERS", "CNT_PASS", "CNT_MARK", "CNT_DROP", "CNT_MIRROR", "CNT_INSERT", "CNT_RELEASE",
    "CNT_OVERFLOW", "CNT_EVT_LOSS", "CNT_SCAN_WAIT", "CNT_TIME_STEP", "BL_OCCUPANCY", "MS_NOW", "EPOCH",
}
PLAIN_RW = {"WSALT_LO", "WSALT_HI", "OP_KEY_LO", "OP_KEY_HI", "OP_ARG",
            "OP_BITMAP0", "OP_BITMAP1", "OP_BITMAP2", "OP_BITMAP3"}
ACTION_COUNTER = ("CNT_PASS", "CNT_MARK", "CNT_DROP", "CNT_MIRROR")
RECORD_COUNTER = {1: "CNT_INSERT", 2: "CNT_RELEASE", 3: "CNT_OVERFLOW"}
COUNTERS = ("CNT_HEADERS",) + ACTION_COUNTER + tuple(RECORD_COUNTER.values()) + (
    "CNT_EVT_LOSS", "CNT_SCAN_WAIT", "CNT_TIME_STEP")

# first cycle a register shows a change, counted from the acceptance of the item behind it
VISIBLE = {
    "CNT_HEADERS": 1,
    "CNT_PASS": 11,
    "CNT_MARK": 11,
    "CNT_DROP": 11,
    "CNT_MIRROR": 11,
    "CNT_INSERT": 10,
    "CNT_RELEASE": 10,
    "CNT_OVERFLOW": 10,
    "CNT_EVT_LOSS": 10,
    "BL_OCCUPANCY": 9,
}


class Bank:
    __slots__ = ("mode", "window_ms", "threshold", "block_ms", "scan_interval")

    def __init__(self, mode, window_ms, threshold, block_ms, scan_interval):
        self.mode = mode
        self.window_ms = window_ms
        self.threshold = threshold
        self.block_ms = block_ms
        self.scan_interval = scan_interval

    @property
    def v4_prefix24(self):
        return self.mode & 1

    @property
    def v6_fold128(self):
        return (self.mode >> 1) & 1

    @property
    def field(self):
        return (self.mode >> 2) & 3

    @property
    def action(self):
        return (self.mode >> 4) & 3


class Result:
    def __init__(self):
        self.accepts = []
        self.verdicts = []
        self.verdict_of = {}
        self.events = []
        self.axi = []
        self.items = []
        self.trace = {
            "window_end": [], "tick": [], "step": [], "commit": [], "wsalt_flip": [],
            "scan": [], "sw": [], "reset": [], "visible": {},
        }
        self.end = None
        self.stats = {}


class CycleModel(StimulusIntake):
    def __init__(self, prof, hasher, keep_items=False, watch=()):
        if isinstance(prof, str):
            prof = PROFILES[prof]
        self.prof = prof
        self.hasher = hasher
        self.keep_items = keep_items
        self.watch = set(watch)
        self.tables = Tables(prof)

    # reset

    def reset_bank(self):
        return Bank(0x10, 1000, self.prof.threshold_reset, 60000, 64)

    def reset(self, first_cycle):
        prof = self.prof
        self.base = first_cycle
        self.tables.clear()
        self.pipe = {}
        self.worst = {}
        self.accepted_at = {}
        self.verdict_port = VerdictPort(prof.vfifo_depth)
        self.efifo = EventFifo(prof.efifo_depth)
        self.seq = 0

        self.shadow = {"MODE": 0x10, "WINDOW_MS": 1000, "THRESHOLD": prof.threshold_reset,
                       "BLOCK_MS": 60000, "SCAN_INTERVAL": 64}
        self.banks = [self.reset_bank(), self.reset_bank()]
        self.active = 0
        self.commit_pending = False
        self.commit_from = 0
        self.commit_bank = None
        self.commit_modechg = False

        self.regs = {name: 0 for name in PLAIN_RW}
        self.regs["OP_CMD"] = 0
        self.wsalt = [0, 0]
        self.wsel = 0
        self.wsalt_pending = False
        self.wsalt_staged = 0
        self.wsalt_stage_cycle = -1
        self.bsalt = 0
        self.gen = 0

        self.op_pending = False
        self.op_busy = False
        self.op_operands = (0, 0, 0)
        self.op_status = {"done": 0, "result": 0, "way": 0, "set": 0, "expiry": 0, "count": 0,
                          "reported": 0, "stamp": 0, "bitmap": 0}

        self.counters = {name: 0 for name in COUNTERS}
        self.occupancy = 0
        self.sticky = 0
        self.landing = {}

        self.time_base = TimeBase(prof.ns_per_ms, prof.step_limit_ns)
        self.wcount = 0
        self.epoch = 0

        self.scan = ScanSchedule(prof.scan_gap, prof.scan_pending_max)
        self.sk_ptr = 0
        self.bl_ptr = 0
        self.age_cur = 0
        self.age_prev = 0
        self.port = RegisterPort()

    @property
    def ms(self):
        return self.time_base.ms

        self.b_due = None
        self.r_due = None

    # stimulus

    # register reads

    def status_word(self, cycle):
        done = (cycle - self.base) >= self.prof.init_done_cycle
        return (int(done) | self.commit_pending << 1 | self.wsalt_pending << 2
                | self.op_busy << 3 | self.active << 4)

    def read_register(self, addr, cycle):
        name = REG_NAME.get(addr)
        if name is None:
            return 2, 0
        bank = self.banks[self.active]
        ops = self.op_status
        if name == "ID":
            value = ID_VALUE
        elif name == "STATUS":
            value = self.status_word(cycle)
        elif name == "STICKY":
            value = self.sticky
        elif name == "CTRL":
            value = 0
        elif name in self.shadow:
            value = self.shadow[name]
        elif name == "ACTIVE_MODE":
            value = bank.mode
        elif name == "ACTIVE_WINDOW_MS":
            value = bank.window_ms
        elif name == "ACTIVE_THRESHOLD":
            value = bank.threshold
        elif name == "ACTIVE_BLOCK_MS":
            value = bank.block_ms
        elif name == "ACTIVE_SCAN_INTERVAL":
            value = bank.scan_interval
        elif name in self.regs:
            value = self.regs[name]
        elif name == "BSALT_LO":
            value = self.bsalt & M32
        elif name == "BSALT_HI":
            value = self.bsalt >> 32
        elif name == "BSALT_GEN":
            value = self.gen
        elif name == "OP_STATUS":
            value = (self.op_busy | ops["done"] << 1 | ops["result"] << 4 | ops["way"] << 8
                     | (ops["set"] & 0xFFFF) << 16)
        elif name == "OP_RES_EXPIRY":
            value = ops["expiry"]
        elif name == "OP_RES_SLOT":
            value = ops["count"] & 0xFF | ops["reported"] << 8 | ops["stamp"] << 16
        elif name.startswith("OP_RES_BITMAP"):
            value = (ops["bitmap"] >> (32 * int(name[-1]))) & M32
        elif name in self.counters:
            value = self.counters[name]
        elif name == "BL_OCCUPANCY":
            value = self.occupancy
        elif name == "MS_NOW":
            value = self.ms
        elif name == "EPOCH":
            value = self.epoch & 0xFFFF
        else:
            raise AssertionError(name)
        return 0, value & M32

    # counter and occupancy changes land in the cycle the register first shows them

    def count(self, name, visible, delta=1):
        self.landing.setdefault(visible, []).append((name, delta))

    def land(self, cycle):
        for name, delta in self.landing.pop(cycle, ()):
            if name == "BL_OCCUPANCY":
                self.occupancy += delta
            else:
                self.counters[name] = (self.counters[name] + delta) & M32

    def sample(self, cycle):
        for name in self.watch:
            value = self.read_register(REG[name], cycle)[1]
            if self.sampled.get(name) != value:
                self.sampled[name] = value
                self.res.trace["visible"].setdefault(name, []).append(cycle)

    # register writes, decided with the state at the start of the cycle

    def decide_write(self, cycle, addr, data, strb):
        name = REG_NAME.get(addr)
        if strb != 0xF or name is None or name in READ_ONLY:
            return 2, None
        prof = self.prof
        data &= M32
        if name == "STICKY":
            return 0, ("sticky", data & 7)
        if name == "CTRL":
            if data & 1 and self.commit_pending:
                return 2, None
            return 0, ("ctrl", data & 3)
        if name == "MODE":
            if (data >> 2) & 3 == 3 or (data >> 4) & 3 == 0:
                return 2, None
            data &= 0x3F
        elif name == "WINDOW_MS":
            if not prof.window_ms_min <= data <= prof.window_ms_max:
                return 2, None
        elif name == "THRESHOLD":
            if not 1 <= data <= prof.bm_bits:
                return 2, None
        elif name == "OP_ARG":
            if data >> 31:
                return 2, None
        elif name == "BLOCK_MS":
            if not 1 <= data <= 0x7FFFFFFF:
                return 2, None
        elif name == "SCAN_INTERVAL":
            if not prof.scan_interval_min <= data <= prof.scan_interval_max:
                return 2, None
        elif name in ("BSALT_LO", "BSALT_HI"):
            if self.occupancy != 0:
                return 2, None
            return 0, ("bsalt", name, data)
        elif name == "OP_CMD":
            code = data & 7
            if self.op_busy or code in (0, 7):
                return 2, None
            return 0, ("opcmd", code)
        return 0, ("reg", name, data)

    def apply_write(self, cycle, action):
        kind = action[0]
        if kind == "sticky":
            self.sticky &= ~action[1]
        elif kind == "ctrl":
            if action[1] & 1:
                staged = Bank(self.shadow["MODE"], self.shadow["WINDOW_MS"], self.shadow["THRESHOLD"],
                              self.shadow["BLOCK_MS"], self.shadow["SCAN_INTERVAL"])
                self.commit_pending = True
                self.commit_from = cycle + 1
                self.commit_bank = staged
                self.commit_modechg = (staged.mode & 0xF) != (self.banks[self.active].mode & 0xF)
            if action[1] & 2:
                self.wsalt_pending = True
                self.wsalt_staged = self.regs["WSALT_HI"] << 32 | self.regs["WSALT_LO"]
                self.wsalt_stage_cycle = cycle
        elif kind == "bsalt":
            if action[1] == "BSALT_LO":
                self.bsalt = (self.bsalt & ~M32) | action[2]
            else:
                self.bsalt = (self.bsalt & M32) | action[2] << 32
            self.gen = (self.gen + 1) & 0xF
        elif kind == "opcmd":
            # operands are taken with the command, so later writes belong to the next op
            self.regs["OP_CMD"] = action[1]
            self.op_operands = (self.regs["OP_KEY_HI"] << 32 | self.regs["OP_KEY_LO"], self.regs["OP_ARG"],
                                sum(self.regs[f"OP_BITMAP{i}"] << (32 * i) for i in range(4)))
            self.op_pending = True
            self.op_busy = True
            self.op_status["done"] = 0
        elif kind == "reg":
            if action[1] in self.shadow:
                self.shadow[action[1]] = action[2]
            else:
                self.regs[action[1]] = action[2]

    # items

    def new_item(self, kind, cycle):
        item = Item(kind, cycle)
        item.ms = self.ms
        item.epoch = self.epoch
        item.bank = self.active
        item.cfg = self.banks[self.active]
        item.wsel = self.wsel
        item.gen = self.gen
        item.sweep_pos = self.sk_ptr
        item.cur_old = self.age_cur >= 128
        item.prev_old = self.age_prev >= 128
        item.worst = 0
        return item

    def stage_key(self, item):
        if item.kind == "hdr":
            desc = item.desc
            cfg = item.cfg
            item.key = self.hasher.key(desc, cfg.v4_prefix24, cfg.v6_fold128)
            item.other_key = self.hasher.other_key(desc, cfg.v4_prefix24, cfg.v6_fold128)
            field = cfg.field
            proto = (desc >> 296) & 0xFF
            item.counted = field not in (FIELD_PORT, FIELD_PAIR) or proto in PORT_PROTOCOLS
        elif item.kind == "sw":
            item.key = item.op_key

    def stage_hash(self, item):
        if item.kind not in ("hdr", "sw"):
            return
        wsalt = self.wsalt[item.wsel]
        hasher = self.hasher
        item.sk_set, item.fp = hasher.sketch_index(item.key, wsalt)
        if item.kind == "hdr":
            item.bit, item.admit = hasher.bit_index(item.desc, item.cfg.field, wsalt, item.fp)
            item.bl_other_set = hasher.blacklist_index(item.other_key, self.bsalt)
        item.bl_set = hasher.blacklist_index(item.key, self.bsalt)

    # main loop

    def run(self, lines, end=None):
        prof = self.prof
        self.parse(lines)
        if end is None:
            end = self.end_line
        auto_end = end is None
        limit = self.last_stim_cycle() + 4000 if auto_end else end
        res = Result()
        self.res = res
        self.sampled = {}
        self.reset(0)
        reset_ranges = deque(self.resets)
        segment = 0
        desc_ready = 0
        quiet_since = None
        last_stim = self.last_stim_cycle()
        cycle = 0
        while cycle <= limit:
            vready, eready = self.ready_levels(cycle)
            time_ns = self.time_at(cycle)

            # reset
            if reset_ranges and reset_ranges[0][0] <= cycle:
                start, length = reset_ranges[0]
                if cycle == start:
                    # requests listed above the reset line are dropped, presented or not
                    res.trace["reset"].append(cycle)
                    segment += 1
                    self.drop_before(segment)
                    self.port.hold_off()
                    desc_ready = 0
                if cycle == start + length - 1:
                    reset_ranges.popleft()
                    self.reset(cycle + 1)
                cycle += 1
                continue

            k = cycle - self.base
            init_done = k >= prof.init_done_cycle
            vstart = self.verdict_port.begin_cycle()
            estart = self.efifo.begin_cycle()
            sticky_set = 0
            self.land(cycle)
            if self.watch:
                self.sample(cycle)

            # register read, value at the start of the cycle
            read_now, write_action = self.port.step(cycle, self.reads, self.writes, res.axi,
                                                    lambda addr: self.read_register(addr, cycle),
                                                    lambda addr, data, strb: self.decide_write(cycle, addr, data,
                                                                                               strb))

            # time base
            tick, step = self.time_base.sample(time_ns)
            if step:
                self.count("CNT_TIME_STEP", cycle + 1)
                sticky_set |= 4
                res.trace["step"].append(cycle)

            # commit and window end
            commit_apply = False
            if self.commit_pending and cycle >= self.commit_from and (tick or not self.commit_modechg):
                inactive = 1 - self.active
                commit_apply = not any(
                    (cycle - d) in self.pipe and self.pipe[cycle - d].bank == inactive
                    for d in range(1, prof.pipe_last + 1))
            window_end = tick and (self.wcount + 1 >= self.banks[self.active].window_ms
                                   or (commit_apply and self.commit_modechg))

            # S1 and S2
            item = self.pipe.get(cycle - 1)
            if item is not None:
                self.stage_key(item)
            item = self.pipe.get(cycle - prof.hash_stage)
            if item is not None:
                self.stage_hash(item)

            # S8 decisions
            item = self.pipe.get(cycle - prof.decide_stage)
            if item is not None:
                self.tables.process(item, self.gen)
                self.count_records(item)
                if item.kind == "hdr":
                    action = item.cfg.action if item.block else 0
                    item.verdict = (item.seq << 6) | (item.reason << 2) | action

            # salt write against an S8 store
            if write_action is not None and write_action[0] == "bsalt" and item is not None and any(
                    record & 0xF == REC_INSERT for record in item.records):
                write_action = None
                self.port.b_due = ("B", cycle + 1, 2)

            # S9 records, table writes, software result
            item = self.pipe.get(cycle - prof.record_stage)
            record = self.efifo.pop(eready)
            if record is not None:
                res.events.append((cycle, record))
            if item is not None:
                for record in self.efifo.push(item.records):
                    self.count("CNT_EVT_LOSS", item.cycle + VISIBLE["CNT_EVT_LOSS"])
                    sticky_set |= 1
                if item.kind == "sw":
                    self.op_status.update(item.result)
                    self.op_status["done"] = 1
                    self.op_busy = False

            # S11 verdict port
            item = self.pipe.get(cycle - prof.verdict_latency)
            new_verdict = (item.cycle, item.verdict) if item is not None and item.kind == "hdr" else None
            sent = self.verdict_port.step(new_verdict, vready)
            if sent is not None:
                self.emit_verdict(cycle, sent)

            # S0 arbitration
            injected = None
            scan_injected = False
            if k < prof.init_items:
                injected = self.new_item("init", cycle)
                injected.init_row = k
            elif init_done:
                in_flight = sum(self.accepted_at.get(cycle - d, 0) for d in range(1, prof.pipe_last + 1))
                tready = (not self.verdict_port.hold) and vstart + in_flight < prof.vfifo_depth
                presented = self.desc_q and max(self.desc_q[0][0], desc_ready) <= cycle
                if tready and presented:
                    _, desc, _ = self.desc_q.popleft()
                    desc_ready = cycle + 1
                    injected = self.new_item("hdr", cycle)
                    injected.desc = desc
                    injected.seq = self.seq
                    injected.worst = 2
                    self.seq = (self.seq + 1) % (1 << prof.seq_bits)
                    self.accepted_at[cycle] = 1
                    res.accepts.append(cycle)
                    self.count("CNT_HEADERS", cycle + VISIBLE["CNT_HEADERS"])
                else:
                    room = estart + sum(self.worst.get(cycle - d, 0) for d in range(1, prof.record_stage + 1))
                    if self.op_pending and room + 2 <= prof.efifo_maint_limit:
                        injected = self.new_item("sw", cycle)
                        injected.op = self.regs["OP_CMD"]
                        injected.op_key, injected.op_arg, injected.op_bitmap = self.op_operands
                        injected.worst = 2
                        self.op_pending = False
                        res.trace["sw"].append(cycle)
                    elif self.scan.ready(cycle):
                        injected = self.new_item("scan", cycle)
                        injected.scan_bl = room + 4 <= prof.efifo_maint_limit
                        injected.bl_ptr = self.bl_ptr
                        injected.worst = 4 if injected.scan_bl else 0
                        scan_injected = True
                        self.scan.taken(cycle)
                        res.trace["scan"].append((cycle, injected.sweep_pos,
                                                  injected.bl_ptr if injected.scan_bl else None, room))
            if injected is not None:
                self.pipe[cycle] = injected
                self.worst[cycle] = injected.worst
                if self.keep_items:
                    res.items.append(injected)

            # end of cycle: register read and write
            if read_now is not None:
                self.port.r_due = read_now
            if write_action is not None:
                self.apply_write(cycle, write_action)

            # end of cycle: time base and windows
            self.time_base.end_cycle()
            if tick:
                res.trace["tick"].append(cycle)
            if window_end:
                res.trace["window_end"].append(cycle)
                self.epoch = (self.epoch + 1) & 0xFFFF
                self.wcount = 0
                # a window end in the staging cycle itself leaves the salt for the next one
                if self.wsalt_pending and cycle > self.wsalt_stage_cycle:
                    self.wsalt[1 - self.wsel] = self.wsalt_staged
                    self.wsel ^= 1
                    self.wsalt_pending = False
                    res.trace["wsalt_flip"].append(cycle)
            elif tick:
                self.wcount += 1

            # end of cycle: sweep ages and overdue flag
            if init_done:
                if self.age_prev >= 128 or (self.age_cur >= 128 and self.sk_ptr > 0):
                    sticky_set |= 2
                cur = min(255, self.age_cur + window_end)
                prev = min(255, self.age_prev + window_end)
                if scan_injected and injected.sweep_pos == prof.sk_sets - 1:
                    self.age_prev, self.age_cur = cur, 0
                else:
                    self.age_cur, self.age_prev = cur, prev
            if scan_injected:
                self.sk_ptr = (self.sk_ptr + 1) % prof.sk_sets
                if injected.scan_bl:
                    self.bl_ptr = (self.bl_ptr + 1) % prof.bl_sets

            # end of cycle: scan timer
            if init_done and self.scan.end_cycle(self.banks[self.active].scan_interval, scan_injected):
                self.count("CNT_SCAN_WAIT", cycle + 1)

            # end of cycle: commit
            if commit_apply:
                self.banks[1 - self.active] = self.commit_bank
                self.active ^= 1
                self.commit_pending = False
                res.trace["commit"].append(cycle)

            self.sticky |= sticky_set
            self.verdict_port.end_cycle()

            # retire
            self.pipe.pop(cycle - prof.pipe_last, None)
            self.worst.pop(cycle - prof.pipe_last, None)
            self.accepted_at.pop(cycle - prof.pipe_last, None)

            if auto_end:
                busy = (self.pipe or len(self.verdict_port) or (len(self.efifo) and eready) or self.desc_q
                        or self.writes or self.reads or self.port.busy or self.op_pending or self.op_busy
                        or self.landing
                        or reset_ranges or cycle < last_stim)
                if busy:
                    quiet_since = None
                elif quiet_since is None:
                    quiet_since = cycle
                elif cycle - quiet_since >= 16:
                    break
            cycle += 1

        res.end = min(cycle, limit)
        if self.desc_q or self.writes or self.reads:
            raise ValueError("stimulus left unpresented at the end of the run")
        res.stats = {"sketch_writes": self.tables.sketch_writes}
        return res

    def emit_verdict(self, cycle, entry):
        accepted, verdict = entry
        self.res.verdicts.append((cycle, verdict))
        self.res.verdict_of[accepted] = (cycle, verdict)

    def count_records(self, item):
        for record in item.records:
            name = RECORD_COUNTER[record & 0xF]
            self.count(name, item.cycle + VISIBLE[name])
        if item.occupancy_delta:
            self.count("BL_OCCUPANCY", item.cycle + VISIBLE["BL_OCCUPANCY"], item.occupancy_delta)
        if item.kind == "hdr":
            name = ACTION_COUNTER[item.cfg.action if item.block else 0]
            self.count(name, item.cycle + VISIBLE[name])
