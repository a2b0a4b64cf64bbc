import os
import sys
from collections import deque

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))

from cycle_parts import EventFifo, RegisterPort, ScanSchedule, StimulusIntake, TimeBase, VerdictPort  # noqa: E402
from vol_params import (
    PROFILES, M32, ID_VALUE, MODE_RESET, WINDOW_MS_RESET, HOLD_MS_RESET, SCAN_INTERVAL_RESET, RATE_RESET,
    TOLERANCE_RESET, ACTION_RESET, REC_INSERT, REC_RELEASE, RSN_CONFORM, RSN_EXCEED, RSN_DETECTED,
    register_map, profile_reg,
)
from vol_tables import Item, Tables  # noqa: E402

# first cycle a register shows a change, counted from the acceptance of the item behind it
VISIBLE = {
    "CNT_HEADERS": 1,
    "CNT_CONFORM": 11,
    "CNT_EXCEED": 11,
    "CNT_INSERT": 10,
    "CNT_RELEASE": 10,
    "CNT_REFUSE": 10,
    "CNT_EVT_LOSS": 10,
    "POL_OCCUPANCY": 9,
}
COUNTERS = ("CNT_HEADERS", "CNT_CONFORM", "CNT_EXCEED", "CNT_INSERT", "CNT_RELEASE", "CNT_REFUSE",
            "CNT_EVT_LOSS", "CNT_SCAN_WAIT", "CNT_TIME_STEP")
SHADOW = ("MODE", "WINDOW_MS", "THRESHOLD", "HOLD_MS", "SCAN_INTERVAL", "DETECT_PROFILE")
PLAIN_RW = ("WSALT_LO", "WSALT_HI", "OP_KEY0", "OP_KEY1", "OP_KEY2", "OP_ARG")
READ_ONLY = {
    "ID", "STATUS", "ACTIVE_MODE", "ACTIVE_WINDOW_MS", "ACTIVE_THRESHOLD", "ACTIVE_HOLD_MS",
    "ACTIVE_SCAN_INTERVAL", "ACTIVE_DETECT_PROFILE", "PSALT_GEN", "OP_STATUS", "OP_RES_EXPIRY",
    "OP_RES_TAT0", "OP_RES_TAT1", "OP_RES_TAT2", "OP_RES_COUNT0", "OP_RES_COUNT1", "OP_RES_COUNT2",
    "OP_RES_COUNT3", "OP_RES_ESTIMATE", "POL_OCCUPANCY", "MS_NOW", "EPOCH",
} | set(COUNTERS)
MODE_FIELDS = 0x007F_3F03
OP_CMD_FIELDS = 0x17F


def rate_word(mant, exp):
    return (exp & 0x1F) << 16 | (mant & 0xFFF)


class Bank:
    def __init__(self, shadow, profiles):
        self.mode = shadow["MODE"]
        self.window_ms = shadow["WINDOW_MS"]
        self.threshold = shadow["THRESHOLD"]
        self.hold_ms = shadow["HOLD_MS"]
        self.scan_interval = shadow["SCAN_INTERVAL"]
        self.detect_profile = shadow["DETECT_PROFILE"]
        # (mantissa, exponent, tolerance in ns, action) per profile
        self.profiles = [(rate & 0xFFF, (rate >> 16) & 0x1F, tolerance, action)
                         for rate, tolerance, action in profiles]

    @property
    def direction(self):
        return self.mode & 1

    @property
    def metric(self):
        return (self.mode >> 1) & 1

    @property
    def v4_len(self):
        return (self.mode >> 8) & 0x3F

    @property
    def v6_len(self):
        return (self.mode >> 16) & 0x7F


class Result:
    def __init__(self):
        self.accepts = []
        self.verdicts = []
        self.verdict_of = {}
        self.events = []
        self.axi = []
        self.items = []
        self.trace = {"window_end": [], "tick": [], "step": [], "commit": [], "wsalt_flip": [], "scan": [],
                      "sw": [], "reset": [], "lost": [], "visible": {}}
        self.end = None
        self.stats = {}


class CycleModel(StimulusIntake):
    def __init__(self, prof, hasher, keep_items=False):
        if isinstance(prof, str):
            prof = PROFILES[prof]
        self.prof = prof
        self.hasher = hasher
        self.keep_items = keep_items
        self.regmap = register_map(prof)
        self.regname = {addr: name for name, addr in self.regmap.items()}
        self.tables = Tables(prof)

    # reset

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

        self.shadow = {"MODE": MODE_RESET, "WINDOW_MS": WINDOW_MS_RESET, "THRESHOLD": prof.threshold_reset,
                       "HOLD_MS": HOLD_MS_RESET, "SCAN_INTERVAL": SCAN_INTERVAL_RESET, "DETECT_PROFILE": 0}
        self.profile_shadow = [[RATE_RESET, TOLERANCE_RESET, ACTION_RESET] for _ in range(prof.profiles)]
        self.banks = [self.staged_bank(), self.staged_bank()]
        self.active = 0
        self.commit_pending = False
        self.commit_from = 0
        self.commit_bank = None
        self.commit_modechg = False

        self.regs = {name: 0 for name in PLAIN_RW}
        self.op_cmd = 0
        self.wsalt = [0, 0]
        self.wsel = 0
        self.wsalt_pending = False
        self.wsalt_staged = 0
        self.wsalt_stage_cycle = -1
        self.psalt = 0
        self.gen = 0

        self.op_pending = False
        self.op_busy = False
        self.op_operands = None
        self.op_status = {"done": 0, "result": 0, "way": 0, "set": 0, "valid": 0, "static": 0, "profile": 0,
                          "expiry": 0, "tat": 0, "counts": [0] * prof.cms_rows, "estimate": 0}

        self.counters = {name: 0 for name in COUNTERS}
        self.occupancy = 0
        self.sticky = 0
        self.landing = {}

        self.time_base = TimeBase(prof.ns_per_ms, prof.step_limit_ns, prof.clock_step_ns)
        self.wcount = 0
        self.epoch = 0

        self.scan = ScanSchedule(prof.scan_gap, prof.scan_pending_max)
        self.cms_ptr = 0
        self.pol_ptr = 0
        self.age_cur = 0
        self.age_prev = 0

        self.port = RegisterPort()

    @property
    def ms(self):
        return self.time_base.ms

    @property
    def now(self):
        return self.time_base.now

    def staged_bank(self):
        return Bank(self.shadow, self.profile_shadow)

    # register reads

    def status_word(self, cycle):
        done = (cycle - self.base) >= self.prof.init_done_cycle
        return (int(done) | self.commit_pending << 1 | self.wsalt_pending << 2
                | self.op_busy << 3 | self.active << 4)

    def read_register(self, addr, cycle):
        name = self.regname.get(addr)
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
        elif name.startswith("PROFILE_"):
            field, index = name[8:-1], int(name[-1])
            value = self.profile_shadow[index][("RATE", "TOLERANCE", "ACTION").index(field)]
        elif name == "ACTIVE_MODE":
            value = bank.mode
        elif name == "ACTIVE_WINDOW_MS":
            value = bank.window_ms
        elif name == "ACTIVE_THRESHOLD":
            value = bank.threshold
        elif name == "ACTIVE_HOLD_MS":
            value = bank.hold_ms
        elif name == "ACTIVE_SCAN_INTERVAL":
            value = bank.scan_interval
        elif name == "ACTIVE_DETECT_PROFILE":
            value = bank.detect_profile
        elif name in self.regs:
            value = self.regs[name]
        elif name == "PSALT_LO":
            value = self.psalt & M32
        elif name == "PSALT_HI":
            value = self.psalt >> 32
        elif name == "PSALT_GEN":
            value = self.gen
        elif name == "OP_CMD":
            value = self.op_cmd
        elif name == "OP_STATUS":
            value = (self.op_busy | ops["done"] << 1 | ops["result"] << 4 | ops["way"] << 8 | ops["set"] << 16
                     | ops["valid"] << 24 | ops["static"] << 25 | ops["profile"] << 28)
        elif name == "OP_RES_EXPIRY":
            value = ops["expiry"]
        elif name.startswith("OP_RES_TAT"):
            value = ops["tat"] >> (32 * int(name[-1]))
        elif name.startswith("OP_RES_COUNT"):
            value = ops["counts"][int(name[-1])]
        elif name == "OP_RES_ESTIMATE":
            value = ops["estimate"]
        elif name in self.counters:
            value = self.counters[name]
        elif name == "POL_OCCUPANCY":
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
        changed = self.res.trace["visible"]
        for name, delta in self.landing.pop(cycle, ()):
            changed.setdefault(name, []).append(cycle)
            if name == "POL_OCCUPANCY":
                self.occupancy += delta
            else:
                self.counters[name] = (self.counters[name] + delta) & M32

    # register writes, decided with the state at the start of the cycle

    def decide_write(self, addr, data, strb):
        name = self.regname.get(addr)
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
            v4_len = (data >> 8) & 0x3F
            v6_len = (data >> 16) & 0x7F
            if not (1 <= v4_len <= 32 and 1 <= v6_len <= 64):
                return 2, None
            data &= MODE_FIELDS
        elif name == "WINDOW_MS":
            if not prof.window_ms_min <= data <= prof.window_ms_max:
                return 2, None
        elif name == "THRESHOLD":
            if not 1 <= data <= prof.count_max:
                return 2, None
        elif name == "HOLD_MS":
            if not 1 <= data <= 0x7FFFFFFF:
                return 2, None
        elif name == "SCAN_INTERVAL":
            if not prof.scan_interval_min <= data <= prof.scan_interval_max:
                return 2, None
        elif name == "DETECT_PROFILE":
            data &= 7
            if data >= prof.profiles:
                return 2, None
        elif name.startswith("PROFILE_RATE"):
            data &= 0x001F_0FFF
            if not data & 0xFFF:
                return 2, None
        elif name.startswith("PROFILE_TOLERANCE"):
            if data == 0:
                return 2, None
        elif name.startswith("PROFILE_ACTION"):
            data &= 3
            if data == 0:
                return 2, None
        elif name == "OP_KEY2":
            data &= 0xFF
        elif name == "OP_ARG":
            if data >> 31:
                return 2, None
        elif name in ("PSALT_LO", "PSALT_HI"):
            if self.occupancy != 0:
                return 2, None
            return 0, ("psalt", name, data)
        elif name == "OP_CMD":
            code = data & 7
            if self.op_busy or not 1 <= code <= 4 or (data >> 4) & 7 >= prof.profiles:
                return 2, None
            return 0, ("opcmd", data & OP_CMD_FIELDS)
        return 0, ("reg", name, data)

    def apply_write(self, cycle, action):
        kind = action[0]
        if kind == "sticky":
            self.sticky &= ~action[1]
        elif kind == "ctrl":
            if action[1] & 1:
                staged = self.staged_bank()
                self.commit_pending = True
                self.commit_from = cycle + 1
                self.commit_bank = staged
                self.commit_modechg = staged.mode != self.banks[self.active].mode
            if action[1] & 2:
                self.wsalt_pending = True
                self.wsalt_staged = self.regs["WSALT_HI"] << 32 | self.regs["WSALT_LO"]
                self.wsalt_stage_cycle = cycle
        elif kind == "psalt":
            if action[1] == "PSALT_LO":
                self.psalt = (self.psalt & ~M32) | action[2]
            else:
                self.psalt = (self.psalt & M32) | action[2] << 32
            self.gen = (self.gen + 1) & 0xF
        elif kind == "opcmd":
            # operands are taken with the command, so later writes belong to the next op
            data = action[1]
            self.op_cmd = data
            key = self.regs["OP_KEY2"] << 64 | self.regs["OP_KEY1"] << 32 | self.regs["OP_KEY0"]
            self.op_operands = (data & 7, key & ((1 << 72) - 1), self.regs["OP_ARG"], (data >> 4) & 7,
                                bool((data >> 8) & 1))
            self.op_pending = True
            self.op_busy = True
            self.op_status["done"] = 0
        elif kind == "reg":
            name = action[1]
            if name in self.shadow:
                self.shadow[name] = action[2]
            elif name.startswith("PROFILE_"):
                field, index = name[8:-1], int(name[-1])
                self.profile_shadow[index][("RATE", "TOLERANCE", "ACTION").index(field)] = action[2]
            else:
                self.regs[name] = action[2]

    # items

    def new_item(self, kind, cycle):
        prof = self.prof
        item = Item(kind, cycle)
        item.ms = self.ms
        item.now = self.now
        item.epoch = self.epoch
        item.epoch_stamp = self.epoch & prof.stamp_mask
        item.bank = self.active
        item.cfg = self.banks[self.active]
        item.wsel = self.wsel
        item.gen = self.gen
        item.sweep_pos = self.cms_ptr
        item.cur_old = self.age_cur >= prof.age_limit
        item.prev_old = self.age_prev >= prof.age_limit
        item.scan_pol = False
        item.maint_index = 0
        item.maint_set = 0
        item.seq = 0
        item.worst = 0
        return item

    def stage_key(self, item):
        cfg = item.cfg
        if item.kind == "hdr":
            desc = item.desc
            item.key = self.hasher.key(desc, cfg.direction, cfg.v4_len, cfg.v6_len)
            item.length = (desc >> 320) & 0xFFFF
            item.incr = item.length if cfg.metric else 1
        elif item.kind == "sw":
            item.key = item.op_key

    def stage_hash(self, item):
        if item.kind not in ("hdr", "sw"):
            return
        item.rows = self.hasher.row_indexes(item.key, self.wsalt[item.wsel])
        item.pol_set = self.hasher.pol_set(item.key, self.psalt)

    def decide(self, item):
        self.tables.process(item, self.gen)
        if item.kind == "hdr":
            item.verdict = (item.seq << 6) | (item.reason << 2) | item.action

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
        self.reset(0)
        reset_ranges = deque(self.resets)
        segment = 0
        desc_ready = 0
        quiet_since = None
        last_stim = self.last_stim_cycle()
        pipe = self.pipe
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

            # register read, value at the start of the cycle
            read_now, write_action = self.port.step(cycle, self.reads, self.writes, res.axi,
                                                    lambda addr: self.read_register(addr, cycle),
                                                    lambda addr, data, strb: self.decide_write(addr, data, strb))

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
                    (cycle - d) in pipe and pipe[cycle - d].bank == inactive for d in range(1, prof.pipe_last + 1))
            window_end = tick and (self.wcount + 1 >= self.banks[self.active].window_ms
                                   or (commit_apply and self.commit_modechg))

            # S1 and S2
            item = pipe.get(cycle - prof.key_stage)
            if item is not None:
                self.stage_key(item)
            item = pipe.get(cycle - prof.hash_stage)
            if item is not None:
                self.stage_hash(item)

            # S8 decisions
            item = pipe.get(cycle - prof.decide_stage)
            if item is not None:
                self.decide(item)
                self.count_item(item)

            # policer salt write against an S8 store
            if write_action is not None and write_action[0] == "psalt" and item is not None and item.store:
                write_action = None
                self.port.b_due = ("B", cycle + 1, 2)

            # S9 records and software result
            item = pipe.get(cycle - prof.record_stage)
            value = self.efifo.pop(eready)
            if value is not None:
                res.events.append((cycle, value))
            if item is not None:
                for value in self.efifo.push(item.records):
                    self.count("CNT_EVT_LOSS", item.cycle + VISIBLE["CNT_EVT_LOSS"])
                    res.trace["lost"].append((cycle, value))
                    sticky_set |= 1
                if item.kind == "sw":
                    self.op_status.update(item.result)
                    self.op_status["done"] = 1
                    self.op_busy = False

            # S11 verdict port
            item = pipe.get(cycle - prof.verdict_latency)
            new_verdict = (item.cycle, item.verdict) if item is not None and item.kind == "hdr" else None
            sent = self.verdict_port.step(new_verdict, vready)
            if sent is not None:
                self.emit_verdict(cycle, sent)

            # S0 arbitration
            injected = None
            scan_injected = False
            if k < prof.init_items:
                injected = self.new_item("init", cycle)
                injected.maint_index = k
                injected.maint_set = k % prof.pol_sets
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
                        (injected.op, injected.op_key, injected.op_hold, injected.op_profile,
                         injected.op_static) = self.op_operands
                        injected.worst = 2
                        self.op_pending = False
                        res.trace["sw"].append(cycle)
                    elif self.scan.ready(cycle):
                        injected = self.new_item("scan", cycle)
                        injected.scan_pol = room + 4 <= prof.efifo_maint_limit
                        injected.maint_index = self.cms_ptr
                        injected.maint_set = self.pol_ptr
                        injected.worst = 4 if injected.scan_pol else 0
                        scan_injected = True
                        self.scan.taken(cycle)
                        res.trace["scan"].append((cycle, injected.maint_index,
                                                  injected.maint_set if injected.scan_pol else None, room))
            if injected is not None:
                pipe[cycle] = injected
                self.worst[cycle] = injected.worst
                if self.keep_items:
                    res.items.append(injected)

            # end of cycle: register read and write
            if read_now is not None:
                self.port.r_due = read_now
            if write_action is not None:
                self.apply_write(cycle, write_action)

            # end of cycle: monotonic clock, millisecond clock and windows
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

            # end of cycle: pass ages and overdue flag
            if init_done:
                limit_age = prof.age_limit
                if self.age_prev >= limit_age or (self.age_cur >= limit_age and self.cms_ptr > 0):
                    sticky_set |= 2
                cur = min(prof.pass_age_max, self.age_cur + window_end)
                prev = min(prof.pass_age_max, self.age_prev + window_end)
                if scan_injected and injected.maint_index == prof.cms_depth - 1:
                    self.age_prev, self.age_cur = cur, 0
                else:
                    self.age_cur, self.age_prev = cur, prev
            if scan_injected:
                self.cms_ptr = (self.cms_ptr + 1) % prof.cms_depth
                if injected.scan_pol:
                    self.pol_ptr = (self.pol_ptr + 1) % prof.pol_sets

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
            old = cycle - prof.pipe_last
            pipe.pop(old, None)
            self.worst.pop(old, None)
            self.accepted_at.pop(old, None)

            if auto_end:
                busy = (pipe or len(self.verdict_port) or (len(self.efifo) and eready) or self.desc_q or self.writes
                        or self.reads or self.port.busy or self.op_pending or self.op_busy or self.landing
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
        tables = self.tables
        res.stats = {"cms_writes": tables.cms_writes, "pol_writes": tables.pol_writes,
                     "bucket_writes": tables.bucket_writes}
        return res

    def emit_verdict(self, cycle, entry):
        accepted, verdict = entry
        self.res.verdicts.append((cycle, verdict))
        self.res.verdict_of[accepted] = (cycle, verdict)

    def count_item(self, item):
        for value in item.records:
            kind = value & 0xF
            if kind == REC_INSERT:
                self.count("CNT_INSERT", item.cycle + VISIBLE["CNT_INSERT"])
            elif kind == REC_RELEASE:
                self.count("CNT_RELEASE", item.cycle + VISIBLE["CNT_RELEASE"])
        if item.refused:
            self.count("CNT_REFUSE", item.cycle + VISIBLE["CNT_REFUSE"])
        if item.occupancy_delta:
            self.count("POL_OCCUPANCY", item.cycle + VISIBLE["POL_OCCUPANCY"], item.occupancy_delta)
        if item.kind == "hdr":
            if item.reason == RSN_CONFORM or (item.reason == RSN_DETECTED and item.conform):
                self.count("CNT_CONFORM", item.cycle + VISIBLE["CNT_CONFORM"])
            elif item.reason == RSN_EXCEED or (item.reason == RSN_DETECTED and not item.conform):
                self.count("CNT_EXCEED", item.cycle + VISIBLE["CNT_EXCEED"])


def profile_registers(prof):
    return [profile_reg(field, index) for index in range(prof.profiles) for field in ("RATE", "TOLERANCE", "ACTION")]
