import random

import stimulus
from syn_model import CycleModel, make_cookie, mss_index
from syn_params import (
    PROFILES, REG, M32, FIN, SYN, RST, ACK, PSH, MODE_BYPASS, MODE_LEARN, MODE_PROTECT, MSS_TABLE_RESET, RSN,
    REASONS, ACTION_NAMES, REC_INSERT, REC_RELEASE, REC_OVERFLOW, ROW_NONE, ipv4_mapped, unpack_verdict,
    unpack_record,
)
from syn_tcp import Connection, Network, Packet

TIME_BASE_NS = 0x0000_1234_5600_0000
CLIENT_PORT = 300
SERVER_PORT = 4
SERVER_NET = 0x0A01_0000
GENERATORS = {}


class SynStim(stimulus.Stim):
    REGISTERS = REG


def generator(function):
    GENERATORS[function.__name__] = function
    return function


class ScenarioError(Exception):
    pass


def service_words(enable=True, mode=MODE_PROTECT, ipv4=True, prefix=SERVER_NET, prefix_len=16, port_lo=80,
                  port_hi=80, mss=1460, wscale=7):
    ctrl = int(enable) | mode << 1 | int(ipv4) << 3 | prefix_len << 8
    return ctrl, port_hi << 16 | port_lo, wscale << 16 | mss, prefix


class Builder:
    def __init__(self, name, profile, seed=1):
        self.name = name
        self.profile = profile
        self.prof = PROFILES[profile]
        self.rng = random.Random(seed)
        self.stim = SynStim(profile)
        self.wnext = 0
        self.rnext = 0
        self.checks = []
        self.key = self.rng.getrandbits(128)
        self.net = None
        self.inc = 1_000_000
        self.mss_table = list(MSS_TABLE_RESET)
        self.settings = {}

    # stimulus

    def note(self, text):
        self.stim.note(text)

    def time(self, cycle, ns, inc):
        self.stim.t(cycle, ns & ((1 << 64) - 1), inc)

    def ready(self, cycle, verdict=None, event=None):
        if verdict is not None:
            self.stim.vr(cycle, verdict)
        if event is not None:
            self.stim.er(cycle, event)

    def header(self, cycle, desc):
        self.stim.h(cycle, desc)

    def write(self, reg, data, at=0, strb=0xF):
        cycle = max(at, self.wnext)
        self.stim.w(cycle, reg, data, strb)
        self.wnext = cycle + 2
        return cycle

    def read(self, reg, at=0):
        cycle = max(at, self.rnext)
        self.stim.rd(cycle, reg)
        self.rnext = cycle + 2
        return cycle

    def reads(self, regs, at=0):
        cycle = None
        for reg in regs:
            cycle = self.read(reg, at)
        return cycle

    def service(self, index, at=0, **fields):
        ctrl, ports, advertise, prefix = service_words(**fields)
        self.write(f"SVC_PORTS{index}", ports, at)
        self.write(f"SVC_ADVERTISE{index}", advertise, at)
        for word in range(4):
            self.write(f"SVC_PREFIX{word}_{index}", (prefix >> (32 * word)) & M32, at)
        return self.write(f"SVC_CTRL{index}", ctrl, at)

    def commit(self, at=0):
        return self.write("CTRL", 1, at)

    def set_key(self, key, at=0):
        for word in range(4):
            self.write(f"KEY{word}", (key >> (32 * word)) & M32, at)
        return self.write("CTRL", 2, at)

    def setup(self, services=None, inside=0xFFFF, grace_ms=0, inc=1_000_000, **shadow):
        """Time base, key, port classes, timeouts and services, then a commit. Returns the first cycle
        for traffic."""
        self.inc = inc
        self.time(0, TIME_BASE_NS, inc)
        self.set_key(self.key)
        self.write("PORT_CLASS0", inside)
        self.write("GRACE_MS", grace_ms)
        self.settings["GRACE_MS"] = grace_ms
        for name, value in shadow.items():
            if name.startswith("MSS_TABLE"):
                self.mss_table[int(name[9:])] = value
            self.write(name, value)
            self.settings[name] = value
        for index, fields in enumerate(services if services is not None else [{}]):
            if fields is not None:
                self.service(index, **fields)
        self.commit()
        return max(self.wnext + 32, self.prof.init_done_cycle + 4)

    def network(self, **options):
        self.net = Network(self.stim, self.rng, CLIENT_PORT, SERVER_PORT, **options)
        return self.net

    def check(self, function):
        self.checks.append(function)

    # addresses and packets

    def client_addr(self, index=None):
        return 0xC633_6400 | (index if index is not None else self.rng.randrange(1, 255)) & 0xFF \
            | (self.rng.randrange(0, 256) << 8 if index is None else 0)

    def server_addr(self, index=1):
        return SERVER_NET | index

    def connection(self, name, start, client=None, server=1, client_port=None, **options):
        conn = Connection(name, client if client is not None else self.client_addr(),
                          self.server_addr(server), client_port or self.rng.randrange(1024, 65536), 80,
                          start=start, **options)
        return conn

    def cookie(self, conn, isn, slot, mss=None, wscale=None, sack=False):
        """The cookie the proxy issues for a SYN of this connection in this slot."""
        index = mss_index(self.mss_table, mss or 0, mss is not None)
        shift = min(wscale, 14) if wscale is not None else 15
        options = index << 5 | shift << 1 | int(sack)
        tup = (ipv4_mapped(conn.client_addr), ipv4_mapped(conn.server_addr), conn.client_port, conn.server_port)
        return make_cookie(self.key, tup, isn, options, slot)

    def packet(self, conn, flags, seq=0, ack=0, inbound=True, **fields):
        if inbound:
            return Packet(conn.client_addr, conn.server_addr, conn.client_port, conn.server_port, flags, seq & M32,
                          ack & M32, ipv4=conn.ipv4, connection=conn, **fields)
        return Packet(conn.server_addr, conn.client_addr, conn.server_port, conn.client_port, flags, seq & M32,
                      ack & M32, ipv4=conn.ipv4, connection=conn, **fields)

    def raw(self, cycle, packet, inside=False):
        packet.ingress_port = SERVER_PORT if inside else CLIENT_PORT
        packet.outside = not inside
        self.stim.h(cycle, packet.desc())

    def model(self):
        return CycleModel(self.prof)


# checks on the model's result

def verdicts(result):
    return [(cycle, item, unpack_verdict(item.verdict)) for cycle, item in result.verdict_items]


def reasons_of(result):
    return [REASONS[v["reason"]] for _, _, v in verdicts(result)]


def records(result, kind=None):
    out = [unpack_record(value) for _, value in result.events]
    return [record for record in out if kind is None or record["kind"] == kind]


def expect(condition, text):
    if not condition:
        raise ScenarioError(text)


def expect_reasons(builder, *wanted):
    def check(result):
        seen = set(reasons_of(result))
        for reason in wanted:
            expect(reason in seen, f"no verdict with reason {reason}")
    builder.check(check)


def expect_network(builder):
    def check(result):
        errors = builder.net.check()
        expect(not errors, "endpoint check: " + "; ".join(errors[:6]))
    builder.check(check)


# header path

@generator
def one_syn(b, ipv4=True):
    start = b.setup()
    conn = b.connection("c1", start)
    isn = b.rng.getrandbits(32)
    b.raw(start, b.packet(conn, SYN, isn, mss=1460, wscale=7, sack_ok=True))
    b.raw(start + 40, b.packet(conn, ACK | SYN, isn, 5))
    expect_reasons(b, "cookie sent")


@generator
def syn_then_ack(b):
    start = b.setup()
    conn = b.connection("c1", start)
    isn = b.rng.getrandbits(32)
    cookie = b.cookie(conn, isn, 0, 1460, 7, True)
    b.raw(start, b.packet(conn, SYN, isn, mss=1460, wscale=7, sack_ok=True))
    b.raw(start + 30, b.packet(conn, ACK, isn + 1, cookie + 1))
    b.raw(start + 31, b.packet(conn, ACK, isn + 1, cookie + 2))
    expect_reasons(b, "cookie sent", "cookie valid", "opening")


@generator
def connection(b, count=1, request=3000, response=5000, gap=3):
    start = b.setup()
    net = b.network()
    for index in range(count):
        net.add(b.connection(f"c{index}", start + gap * index, request=request, response=response))
    expect_network(b)
    expect_reasons(b, "cookie sent", "cookie valid", "established", "tracked")


def build(case):
    name = case["name"]
    builder = Builder(name, case.get("profile", "full"), case.get("seed", 1))
    if case.get("description"):
        builder.note(case["description"])
    GENERATORS[case["generator"]](builder, **case.get("params", {}))
    model = builder.model()
    result = model.run(builder.stim.sorted_lines(), hook=builder.net)
    for check in builder.checks:
        check(result)
    lines = builder.stim.sorted_lines()
    if builder.net is not None:
        # the closed loop added lines while it ran, so a second run on the written lines must agree
        again = builder.model().run(lines)
        expect(again.verdicts == result.verdicts and again.events == result.events and again.axi == result.axi,
               "a run of the written stimulus differs from the closed-loop run")
    lines = lines + [("END", result.end)]
    return builder, lines, result
