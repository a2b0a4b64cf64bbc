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
