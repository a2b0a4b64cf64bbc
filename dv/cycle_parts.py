from collections import deque

M64 = (1 << 64) - 1


def signed64(value):
    value &= M64
    return value - (1 << 64) if value >> 63 else value


class TimeBase:
    """The shared millisecond clock: it ticks when the bus passes the next boundary, re-anchors on a
    step of the bus, and keeps a monotonic nanosecond clock beside it."""

    def __init__(self, ns_per_ms, step_limit_ns, clock_step_ns=3):
        self.ns_per_ms = ns_per_ms
        self.step_limit_ns = step_limit_ns
        self.clock_step_ns = clock_step_ns
        self.reset()

    def reset(self):
        self.ms = 0
        self.now = 0
        self.boundary = 0
        self.prev_time = 0
        self.first = True
        self.delta = 0
        self.was_first = True

    def sample(self, time_ns):
        """The bus value of this cycle. Returns (tick, step); the clocks advance in end_cycle."""
        tick = step = False
        self.delta = 0
        if self.first:
            self.boundary = (time_ns + self.ns_per_ms) & M64
        else:
            self.delta = signed64(time_ns - self.prev_time)
            if self.delta < 0 or self.delta > self.step_limit_ns:
                step = True
                self.boundary = (time_ns + self.ns_per_ms) & M64
            elif signed64(time_ns - self.boundary) >= 0:
                tick = True
                self.boundary = (self.boundary + self.ns_per_ms) & M64
        self.was_first = self.first
        self.first = False
        self.prev_time = time_ns
        self.tick = tick
        self.step = step
        return tick, step

    def end_cycle(self, ms_bits=32):
        if not self.was_first:
            self.now = (self.now + (self.clock_step_ns if self.step else self.delta)) & M64
        if self.tick:
            self.ms = (self.ms + 1) & ((1 << ms_bits) - 1)


class ScanSchedule:
    """Scan ops fall due once per interval, wait in a saturating counter and are taken at least gap
    cycles apart."""

    def __init__(self, gap, pending_max):
        self.gap = gap
        self.pending_max = pending_max
        self.reset()

    def reset(self):
        self.timer = 0
        self.pending = 0
        self.last = None

    def ready(self, cycle):
        return self.pending > 0 and (self.last is None or cycle - self.last >= self.gap)

    def taken(self, cycle):
        self.last = cycle

    def end_cycle(self, interval, injected):
        """Timer and due count at the end of a cycle after initialization. Returns True when a due op
        waited in this cycle."""
        due = self.timer + 1 >= interval
        self.timer = 0 if due else self.timer + 1
        waited = self.pending > 0 and not injected
        self.pending = min(self.pending_max, self.pending + due - injected)
        return waited


class EventFifo:
    """Records enter at the end of their stage's cycle as far as the entries free at the start of the
    cycle allow; the rest are lost."""

    def __init__(self, depth):
        self.depth = depth
        self.entries = deque()
        self.start = 0

    def clear(self):
        self.entries.clear()

    def begin_cycle(self):
        self.start = len(self.entries)
        return self.start

    def pop(self, ready):
        if self.start and ready:
            return self.entries.popleft()
        return None

    def push(self, records):
        """Returns the records that found no room."""
        free = self.depth - self.start
        lost = []
        for value in records:
            if free > 0:
                self.entries.append(value)
                free -= 1
            else:
                lost.append(value)
        return lost

    def __len__(self):
        return len(self.entries)


class VerdictPort:
    """Verdicts go out directly while the FIFO is empty and the port is ready, and queue otherwise. The
    hold flag closes the input after a stall until the FIFO is empty."""

    def __init__(self, depth):
        self.depth = depth
        self.fifo = deque()
        self.hold = False
        self.start = 0

    def clear(self):
        self.fifo.clear()
        self.hold = False

    def begin_cycle(self):
        self.start = len(self.fifo)
        return self.start

    def step(self, new, ready):
        """The verdict ready for output in this cycle, or None. Returns the entry sent, or None."""
        sent = None
        valid = False
        if self.start:
            valid = True
            if ready:
                sent = self.fifo.popleft()
            if new is not None:
                self.fifo.append(new)
        elif new is not None:
            valid = True
            if ready:
                sent = new
            else:
                self.fifo.append(new)
        assert len(self.fifo) <= self.depth, "verdict FIFO overflow"
        self.stall = valid and not ready
        return sent

    def end_cycle(self):
        self.hold = self.stall or (self.hold and self.start != 0)

    def __len__(self):
        return len(self.fifo)


class StimulusIntake:
    """The stimulus lines of the shared testbench as a cycle model takes them. A request belongs to the
    segment after the last RST line above it."""

    def parse(self, lines):
        self.times = []
        self.desc_q = deque()
        self.vr = []
        self.er = []
        self.writes = deque()
        self.reads = deque()
        self.resets = []
        self.end_line = None
        self.segment_count = 0
        self.time_idx = -1
        self.level_idx = [0, 0]
        self.levels = [1, 1]
        for line in lines:
            self.add_line(line)
        for name in ("times", "vr", "er", "resets"):
            seq = getattr(self, name)
            if [x[0] for x in seq] != sorted(x[0] for x in seq):
                raise ValueError(f"{name} lines not sorted")

    def add_line(self, line):
        """Takes one line. A closed-loop generator may add lines for the current cycle or later while
        the model runs."""
        tag = line[0]
        segment = self.segment_count
        if tag == "T":
            self.times.append((line[1], line[2] & M64, line[3]))
        elif tag == "H":
            self.desc_q.append((line[1], line[2], segment))
        elif tag == "VR":
            self.vr.append((line[1], line[2]))
        elif tag == "ER":
            self.er.append((line[1], line[2]))
        elif tag == "W":
            strb = line[4] if len(line) > 4 else 0xF
            self.writes.append((line[1], line[2], line[3], strb, segment))
        elif tag == "RD":
            self.reads.append((line[1], line[2], segment))
        elif tag == "RST":
            self.resets.append((line[1], line[2]))
            self.segment_count += 1
        elif tag == "END":
            self.end_line = line[1]
        elif tag != "#":
            raise ValueError(f"unknown stimulus line {line!r}")

    def ready_levels(self, cycle):
        """Verdict ready and event ready in a cycle; both are high until a VR or ER line says otherwise."""
        for index, seq in enumerate((self.vr, self.er)):
            while self.level_idx[index] < len(seq) and seq[self.level_idx[index]][0] <= cycle:
                self.levels[index] = seq[self.level_idx[index]][1]
                self.level_idx[index] += 1
        return self.levels[0], self.levels[1]

    def drop_before(self, segment):
        """Requests listed above a reset line are dropped, presented or not."""
        for queue in (self.desc_q, self.writes, self.reads):
            while queue and queue[0][-1] < segment:
                queue.popleft()

    def last_stim_cycle(self):
        cycles = [0]
        for seq in (self.times, self.desc_q, self.vr, self.er, self.writes, self.reads):
            if seq:
                cycles.append(seq[-1][0])
        for cycle, length in self.resets:
            cycles.append(cycle + length)
        return max(cycles)

    def time_at(self, cycle):
        while self.time_idx + 1 < len(self.times) and self.times[self.time_idx + 1][0] <= cycle:
            self.time_idx += 1
        if self.time_idx < 0 or self.times[self.time_idx][0] > cycle:
            return 0
        start, ns, inc = self.times[self.time_idx]
        return (ns + (cycle - start) * inc) & M64


class RegisterPort:
    """Timing of the shared AXI4-Lite slave as the testbench drives it: one read and one write at a time,
    the response in the next cycle, and the next request presented in the cycle after the response."""

    def __init__(self):
        self.clear()

    def clear(self):
        self.r_due = None
        self.b_due = None
        self.hold_off()

    def hold_off(self):
        self.read_ready = 0
        self.write_ready = 0

    def respond(self, cycle, out):
        if self.r_due is not None:
            out.append(self.r_due)
            self.r_due = None
            self.read_ready = cycle + 1
        if self.b_due is not None:
            out.append(self.b_due)
            self.b_due = None
            self.write_ready = cycle + 1

    def step(self, cycle, reads, writes, out, read, decide):
        """One cycle of the slave: due responses, then a read and a write taken with the state at the
        start of the cycle. read(addr) gives (resp, value) and decide(addr, data, strb) gives (resp,
        action). Returns the R beat for the next cycle and the write's action for the end of this one."""
        self.respond(cycle, out)
        read_now = None
        request = self.take_read(reads, cycle)
        if request is not None:
            resp, value = read(request[1])
            read_now = ("R", cycle + 1, resp, value, request[1])
        action = None
        request = self.take_write(writes, cycle)
        if request is not None:
            _, addr, data, strb, _ = request
            resp, action = decide(addr, data, strb)
            self.b_due = ("B", cycle + 1, resp)
        return read_now, action

    def take_read(self, reads, cycle):
        if reads and max(reads[0][0], self.read_ready) <= cycle:
            self.read_ready = 1 << 62
            return reads.popleft()
        return None

    def take_write(self, writes, cycle):
        if writes and max(writes[0][0], self.write_ready) <= cycle:
            self.write_ready = 1 << 62
            return writes.popleft()
        return None

    @property
    def busy(self):
        return self.r_due is not None or self.b_due is not None
