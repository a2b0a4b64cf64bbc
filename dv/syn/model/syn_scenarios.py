import random

import stimulus
import syn_sip
from syn_model import CycleModel, make_cookie, mss_index
from syn_table import FlowTable
from syn_params import (
    PROFILES, REG, M32, FIN, SYN, RST, ACK, PSH, MODE_BYPASS, MODE_LEARN, MODE_PROTECT, MSS_TABLE_RESET,
    REASONS, REC_INSERT, REC_RELEASE, REC_OVERFLOW, ipv4_mapped, unpack_verdict,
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


class Builder(stimulus.ScenarioBuilder):
    def __init__(self, name, profile, seed=1):
        self.name = name
        self.profile = profile
        self.prof = PROFILES[profile]
        self.rng = random.Random(seed)
        super().__init__(SynStim(profile))
        self.checks = []
        self.key = self.rng.getrandbits(128)
        self.net = None
        self.inc = 1_000_000
        self.mss_table = list(MSS_TABLE_RESET)
        self.settings = {}

    # stimulus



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

    def live_writes(self, model, cycle, writes):
        """Register writes decided while the closed loop runs, such as a removal once flows have ended."""
        for index, (reg, data) in enumerate(writes):
            line = ("W", cycle + 2 * index, REG[reg] if isinstance(reg, str) else reg, data & M32, 0xF)
            self.stim.lines.append(line)
            model.add_line(line)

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
        """A scripted header. With a network it goes through the network, so its verdict reaches the
        endpoints."""
        if self.net is not None:
            self.net.inject(cycle, packet, inside)
            return
        packet.ingress_port = SERVER_PORT if inside else CLIENT_PORT
        packet.outside = not inside
        self.stim.h(cycle, packet.desc())

    def probe(self, until):
        """Runs the stimulus written so far up to a cycle, to find where ticks and slot advances fall."""
        return self.model().run(self.stim.sorted_lines(), end=until)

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



def flow_tuple_of(conn):
    if conn.ipv4:
        return ipv4_mapped(conn.client_addr), ipv4_mapped(conn.server_addr), conn.client_port, conn.server_port
    return conn.client_addr, conn.server_addr, conn.client_port, conn.server_port


def places_of(b, conn):
    return FlowTable(b.prof).places(syn_sip.flow_hash(b.key, flow_tuple_of(conn)))


def verdict_of(result, packet_filter):
    return [(cycle, item, verdict) for cycle, item, verdict in verdicts(result) if packet_filter(item)]


def expect_no_failed_network(builder):
    expect_network(builder)


@generator
def syn_ack_back_to_back(b, pairs=3):
    """A SYN, its ACK in the next cycle and the ACK again one cycle behind, then the closed loop."""
    start = b.setup()
    net = b.network()
    for index in range(pairs):
        conn = b.connection(f"c{index}", start)
        isn = b.rng.getrandbits(32)
        net.adopt(conn, isn)
        cookie = b.cookie(conn, isn, 0, conn.client_mss, conn.client_wscale, conn.client_sack)
        at = start + 60 * index
        b.raw(at, b.packet(conn, SYN, isn, mss=conn.client_mss, wscale=conn.client_wscale, sack_ok=conn.client_sack))
        b.raw(at + 1, b.packet(conn, ACK, isn + 1, cookie + 1))
        b.raw(at + 2, b.packet(conn, ACK, isn + 1, cookie + 1))
    expect_network(b)
    expect_reasons(b, "cookie sent", "cookie valid", "open again", "established", "tracked")


@generator
def synack_after_insert(b, distances=(1, 2, 3, 4, 21)):
    """The server's SYN-ACK reaches the proxy a few cycles after the ACK that inserts the flow."""
    start = b.setup()
    net = b.network()
    for index, distance in enumerate(distances):
        conn = b.connection(f"d{distance}", start)
        isn = b.rng.getrandbits(32)
        server_isn = b.rng.getrandbits(32)
        net.adopt(conn, isn, server_isn, "SYN_RCVD")
        cookie = b.cookie(conn, isn, 0, conn.client_mss, conn.client_wscale, conn.client_sack)
        at = start + 80 * index
        b.raw(at, b.packet(conn, SYN, isn, mss=conn.client_mss, wscale=conn.client_wscale, sack_ok=conn.client_sack))
        b.raw(at + 1, b.packet(conn, ACK, isn + 1, cookie + 1))
        b.raw(at + 1 + distance, b.packet(conn, SYN | ACK, server_isn, isn + 1, inbound=False), inside=True)
    expect_network(b)
    expect_reasons(b, "established", "establish again", "tracked")


@generator
def lost_syn_recovered(b, count=2):
    """The proxy's SYN to the server is lost; the client's retransmission carries the same cookie and
    gets OPEN again."""
    start = b.setup()
    net = b.network()
    lost = set()
    for index in range(count):
        conn = net.add(b.connection(f"c{index}", start + 5 * index, request=2000, response=2000))
        conn.client.wait_for_peer = True

    def drop_first_syn(cycle, toward_inside, packet):
        if toward_inside and packet.flags == SYN and packet.connection.name not in lost:
            lost.add(packet.connection.name)
            return True
        return False
    net.drop_toward.append(drop_first_syn)
    expect_network(b)
    expect_reasons(b, "cookie valid", "open again", "established")


@generator
def cookie_replaced(b):
    """Two SYNs of one client with different options get two cookies; the second valid ACK in OPENING
    replaces the stored cookie, and the server's SYN-ACK is offset against it."""
    start = b.setup()
    conn = b.connection("c1", start)
    isn = b.rng.getrandbits(32)
    server_isn = b.rng.getrandbits(32)
    first = b.cookie(conn, isn, 0, 1460, 7, True)
    second = b.cookie(conn, isn, 0, 536, None, False)
    b.raw(start, b.packet(conn, SYN, isn, mss=1460, wscale=7, sack_ok=True))
    b.raw(start + 1, b.packet(conn, SYN, isn, mss=536))
    b.raw(start + 2, b.packet(conn, ACK, isn + 1, first + 1))
    b.raw(start + 3, b.packet(conn, ACK, isn + 1, second + 1))
    b.raw(start + 4, b.packet(conn, ACK, isn + 1, second + 1))
    b.raw(start + 5, b.packet(conn, ACK, isn + 1, first + 1))
    b.raw(start + 30, b.packet(conn, SYN | ACK, server_isn, isn + 1, inbound=False), inside=True)

    def check(result):
        values = [(REASONS[v["reason"]], v["value"]) for _, _, v in verdicts(result)]
        expect(values[2] == ("cookie valid", first), f"first ACK: {values[2]}")
        expect(values[3] == ("open again", second) and values[5] == ("open again", first), "open again values")
        expect(values[6] == ("established", (server_isn - first) & M32),
               f"offset against the stored cookie: {values[6]}")
    b.check(check)


@generator
def spoofed_rst_and_syn(b, rsts=12):
    """Off-path RSTs with the client's address over its own and nearby ports, and a spoofed SYN, while the
    flow keeps sending; a new connection on the tuple after the close reuses the way by its cookie."""
    start = b.setup()
    net = b.network()
    conn = net.add(b.connection("victim", start, request=60000, response=60000))
    for index in range(rsts):
        port = conn.client_port if index % 2 == 0 else (conn.client_port + index) & 0xFFFF
        spoof = Packet(conn.client_addr, conn.server_addr, port, conn.server_port, RST, b.rng.getrandbits(32), 0)
        net.inject(start + 300 + 37 * index, spoof)
    net.inject(start + 420, Packet(conn.client_addr, conn.server_addr, conn.client_port, conn.server_port, SYN,
                                   b.rng.getrandbits(32), 0, mss=1460))
    again = b.connection("again", start + 3000, client=conn.client_addr, client_port=conn.client_port,
                         request=2000, response=2000)
    net.add(again)
    expect_network(b)
    expect_reasons(b, "no flow", "SYN on tracked", "SYN on closing", "reused")

    def check(result):
        early = [r for r in records(result, REC_RELEASE) if r["cause"] in (2, 3, 4)]
        expect(not early, "a spoofed RST released the flow")
    b.check(check)


@generator
def outside_source(b):
    """Headers from an outside port with a protected server's source address are dropped as spoofed,
    while the real connection runs."""
    start = b.setup()
    net = b.network()
    conn = net.add(b.connection("real", start, request=20000, response=20000))
    forged = [(SYN | ACK, 0), (RST, 0), (ACK, 0), (ACK | FIN, 0), (SYN, 0)]
    for index, (flags, _) in enumerate(forged):
        packet = Packet(conn.server_addr, conn.client_addr, conn.server_port, conn.client_port, flags,
                        b.rng.getrandbits(32), b.rng.getrandbits(32))
        net.inject(start + 120 + 50 * index, packet)
    # an outbound header of a flow that has no entry, and one between two inside hosts
    net.inject(start + 500, Packet(conn.server_addr, 0xC633_6499, 80, 5555, ACK, 1, 2), inside=True)
    net.inject(start + 510, Packet(SERVER_NET | 9, SERVER_NET | 10, 1000, 2000, ACK, 1, 2), inside=True)
    expect_network(b)
    expect_reasons(b, "spoofed", "untracked", "unprotected")


@generator
def slot_boundary(b):
    """SYN and ACK on either side of a slot boundary, across it in the ACK's own cycle, and two slots
    apart."""
    start = b.setup(SLOT_SEC=1)
    probe = b.probe(start + 10_500)
    first, second = probe.trace["slot"][0], probe.trace["slot"][1]
    b.note(f"slot advances at the end of cycles {first} and {second}")
    plan = [
        ("across", first - 60, first + 60, 0, True),
        ("ack_cycle", first - 1, first + 1, 0, True),
        ("last_cycle", first, first + 1, 0, True),
        ("first_cycle", first + 1, first + 2, 1, True),
        ("two_slots", first - 40, second + 30, 0, False),
        ("next", second - 20, second + 20, 1, True),
    ]
    expected = []
    for index, (name, syn_at, ack_at, slot, valid) in enumerate(plan):
        conn = b.connection(name, start)
        isn = b.rng.getrandbits(32)
        cookie = b.cookie(conn, isn, slot, 1460, 7, True)
        b.raw(syn_at + 2 * index, b.packet(conn, SYN, isn, mss=1460, wscale=7, sack_ok=True))
        b.raw(ack_at + 2 * index + 1, b.packet(conn, ACK, isn + 1, cookie + 1))
        expected.append((name, ack_at + 2 * index + 1, "cookie valid" if valid else "bad cookie", cookie))

    def check(result):
        by_cycle = {item.cycle: v for _, item, v in verdicts(result)}
        for name, cycle, reason, cookie in expected:
            verdict = by_cycle.get(cycle)
            expect(verdict is not None and REASONS[verdict["reason"]] == reason,
                   f"{name}: ACK at {cycle} expected {reason}")
    b.check(check)


@generator
def slot_wrap(b):
    """In slot 0 the previous slot is 0xFFFFFFFF: a cookie made with it validates, one made two slots back
    or for slot 1 does not."""
    start = b.setup()
    cases = [(0xFFFFFFFF, "cookie valid"), (0, "cookie valid"), (0xFFFFFFFE, "bad cookie"), (1, "bad cookie"),
             (0x7FFFFFFF, "bad cookie")]
    expected = []
    for index, (slot, reason) in enumerate(cases):
        conn = b.connection(f"s{index}", start)
        isn = b.rng.getrandbits(32)
        cookie = b.cookie(conn, isn, slot, 1460, 7, True)
        b.raw(start + 3 * index, b.packet(conn, ACK, isn + 1, cookie + 1))
        expected.append(reason)
    b.reads(["SLOT_NOW", "CNT_COOKIES_VALID", "CNT_COOKIES_FAILED", "CNT_DROP_BAD_COOKIE"], start + 60)

    def check(result):
        expect(reasons_of(result) == expected, f"reasons {reasons_of(result)}")
    b.check(check)


@generator
def full_sets(b):
    """All four candidate sets full of live entries: refused inserts with one overflow record per
    millisecond, a learning header refused, then an expired way replaced and the scanner releasing."""
    start = b.setup(services=[{}, {"mode": MODE_LEARN, "port_lo": 81, "port_hi": 81}], HANDSHAKE_MS=300,
                    SCAN_INTERVAL=2048, inc=100_000)
    capacity = b.prof.entries
    at = start
    for index in range(capacity + 3):
        conn = b.connection(f"f{index}", start)
        isn = b.rng.getrandbits(32)
        cookie = b.cookie(conn, isn, 0, 1460, 7, True)
        if index == capacity + 2:
            at += 25
        b.raw(at, b.packet(conn, ACK, isn + 1, cookie + 1))
        at += 1
    learner = b.connection("learner", start)
    learner.server_port = 81
    b.raw(at + 40, b.packet(learner, ACK, 7, 9, inbound=False), inside=True)
    b.reads(["OCCUPANCY", "CNT_REFUSED", "CNT_DROP_TABLE_FULL", "CNT_COOKIES_VALID"], at + 80)

    # after the handshake timeout an expired way is replaced, then a short scan interval releases the rest
    late = at + 3200
    conn = b.connection("late", start)
    isn = b.rng.getrandbits(32)
    b.raw(late, b.packet(conn, ACK, isn + 1, b.cookie(conn, isn, 0, 1460, 7, True) + 1))
    b.write("SCAN_INTERVAL", 4, late + 30)
    b.commit(late + 30)
    b.reads(["OCCUPANCY", "CNT_RELEASE1", "CNT_RELEASE6", "CNT_REFUSED"], late + 400)
    expect_reasons(b, "cookie valid", "table full", "learn refused")

    def check(result):
        overflows = records(result, REC_OVERFLOW)
        expect(len(overflows) == 3, f"{len(overflows)} overflow records, expected 3")
        expect(any(r["cause"] == 6 for r in records(result, REC_RELEASE)), "no replacement release")
        expect(any(r["cause"] == 1 for r in records(result, REC_RELEASE)), "no handshake expiry release")
    b.check(check)


@generator
def expired_beside_free(b):
    """An expired, unreleased entry of the inserting flow sits beside a free way: the insert reuses it
    with a release record first, for a cookie and for a software insert."""
    start = b.setup(HANDSHAKE_MS=50, SCAN_INTERVAL=2048)
    flows = []
    while len(flows) < 2:
        conn = b.connection(f"e{len(flows)}", start)
        if places_of(b, conn)[0][0] > 8:
            flows.append(conn)
    first, second = flows
    isn = b.rng.getrandbits(32)
    cookie = b.cookie(first, isn, 0, 1460, 7, True)
    b.raw(start, b.packet(first, ACK, isn + 1, cookie + 1))
    b.raw(start + 120, b.packet(first, ACK, isn + 1, cookie + 1))

    isn2 = b.rng.getrandbits(32)
    b.raw(start + 2, b.packet(second, ACK, isn2 + 1, b.cookie(second, isn2, 0, 1460, 7, True) + 1))
    sw_at = start + 200
    for index, word in enumerate(syn_sip_words(second.client_addr)):
        b.write(f"OP_CLIENT{index}", word, sw_at)
    for index, word in enumerate(syn_sip_words(second.server_addr)):
        b.write(f"OP_SERVER{index}", word, sw_at)
    b.write("OP_PORTS", second.server_port << 16 | second.client_port, sw_at)
    b.write("OP_VALUE", 0x1234_5678, sw_at)
    b.write("OP_CMD", 1 | 1 << 5, sw_at)
    b.reads(["OP_STATUS", "OP_RES_VALUE", "OP_RES_EXPIRY", "OCCUPANCY", "CNT_RELEASE5"], sw_at + 60)

    def check(result):
        releases = records(result, REC_RELEASE)
        inserts = records(result, REC_INSERT)
        expect([r["cause"] for r in releases] == [5, 5], f"release causes {[r['cause'] for r in releases]}")
        for release in releases:
            expect(any((i["subtable"], i["set"], i["way"]) == (release["subtable"], release["set"], release["way"])
                       for i in inserts), "the reused way differs from the released one")
    b.check(check)


def syn_sip_words(addr):
    return [(addr >> (32 * index)) & M32 for index in range(4)]


@generator
def fin_both_directions(b, close_ms=100):
    """FIN in both directions moves the flow to CLOSING, and the scanner releases it after the close
    timeout with cause closed."""
    start = b.setup(CLOSE_MS=close_ms, SCAN_INTERVAL=4)
    net = b.network()
    net.add(b.connection("c1", start, request=4000, response=3000))
    b.reads(["OCCUPANCY", "CNT_RELEASE2"], start + 800 + close_ms)
    expect_network(b)

    def check(result):
        causes = [r["cause"] for r in records(result, REC_RELEASE)]
        expect(causes == [2], f"release causes {causes}")
    b.check(check)


@generator
def rst_each_phase(b):
    """RST from the client and from the server in OPENING, OPEN, PASSTHRU and CLOSING."""
    start = b.setup(services=[{}, {"mode": MODE_LEARN, "port_lo": 81, "port_hi": 81}])
    net = b.network()
    conn = net.add(b.connection("open_client", start, request=6000, response=6000, expect="reset"))
    conn.client.abort_after = 2000
    conn = net.add(b.connection("open_server", start + 3, request=6000, response=6000, expect="reset"))
    conn.server.abort_after = 2000
    conn = net.add(b.connection("opening_server", start + 6, expect="reset"))
    conn.server.refuse = True
    for index, side in enumerate(("client", "server")):
        conn = b.connection(f"passthru_{side}", start + 9 + 3 * index, request=6000, response=6000, expect="reset")
        conn.server_port = 81
        net.add(conn)
        getattr(conn, side).abort_after = 2000

    # opening, client side: scripted, so no endpoint answers
    scripted = b.connection("opening_client", start)
    isn = b.rng.getrandbits(32)
    b.raw(start + 20, b.packet(scripted, ACK, isn + 1, b.cookie(scripted, isn, 0, 1460, 7, True) + 1))
    b.raw(start + 50, b.packet(scripted, RST, isn + 1))

    # closing: RSTs from both sides after both FINs
    closed = net.add(b.connection("closing", start + 30, request=1000, response=1000))
    b.raw(start + 1500, Packet(closed.client_addr, closed.server_addr, closed.client_port, closed.server_port, RST,
                               1, 0, connection=closed))
    b.raw(start + 1510, Packet(closed.server_addr, closed.client_addr, closed.server_port, closed.client_port, RST,
                               1, 0, connection=closed), inside=True)
    expect_network(b)
    expect_reasons(b, "client reset", "server reset", "tracked", "learned")

    def check(result):
        causes = sorted(r["cause"] for r in records(result, REC_RELEASE))
        expect(causes == [3, 4], f"release causes {causes}")
        closing_rsts = [v for _, item, v in verdicts(result) if v["column"] == 4 and v["row"] in (2, 5)]
        expect(len(closing_rsts) >= 2, "no RST met a CLOSING entry")
    b.check(check)


@generator
def syn_on_open_and_closing(b):
    """A SYN on an OPEN flow is forwarded without a write, a SYN on a CLOSING flow gets a fresh cookie,
    and its valid ACK reuses the way."""
    start = b.setup(services=[{}, {"mode": MODE_LEARN, "port_lo": 81, "port_hi": 81}])
    net = b.network()
    conn = net.add(b.connection("first", start, request=20000, response=20000))
    net.inject(start + 250, b.packet(conn, SYN, 5, mss=1460))
    learned = b.connection("learned", start + 5, request=20000, response=20000)
    learned.server_port = 81
    net.add(learned)
    net.inject(start + 260, b.packet(learned, SYN, 5, mss=1460))
    again = b.connection("again", start + 2000, client=conn.client_addr, client_port=conn.client_port)
    net.add(again)
    expect_network(b)
    expect_reasons(b, "SYN on tracked", "SYN on closing", "reused")


OPTION_CASES = [
    (1460, 7, True), (536, 0, False), (1219, 14, True), (1220, 15, True), (1300, None, False), (9000, 8, True),
    (None, None, False), (100, 2, True), (1360, 3, False), (1400, 1, True), (1440, None, True), (1452, 9, False),
]


@generator
def options(b):
    """Every MSS table entry, values between and below them, absent options, and window scales above
    14, through SYN-ACK and OPEN to the server."""
    start = b.setup(services=[{"mss": 1380, "wscale": 9}])
    net = b.network()
    conns = []
    for index, (mss, wscale, sack) in enumerate(OPTION_CASES):
        conn = b.connection(f"o{index}", start + 4 * index, client_mss=mss, client_wscale=wscale, client_sack=sack,
                            request=1500, response=1500)
        conns.append(net.add(conn))

    def check(result):
        for conn in conns:
            mss, wscale, sack = conn.client_mss, conn.client_wscale, conn.client_sack
            index = mss_index(b.mss_table, mss or 0, mss is not None)
            expected = (b.mss_table[index], min(wscale, 14) if wscale is not None else None, sack)
            expect(conn.server_syn_options == expected,
                   f"{conn.name}: server saw {conn.server_syn_options}, expected {expected}")
            expect(conn.client_synack_options == (1380, 9, sack),
                   f"{conn.name}: client saw {conn.client_synack_options}")
    b.check(check)
    expect_network(b)


@generator
def one_flow_every_cycle(b, segments=300):
    """One flow sends a header in every cycle for hundreds of cycles, in both directions."""
    start = b.setup()
    net = b.network()
    conn = net.add(b.connection("busy", start, request=100 * segments, response=100 * segments))
    conn.client.mss = 100
    conn.server.mss = 100
    expect_network(b)

    def check(result):
        cycles = result.accepts
        run = best = 1
        for before, after in zip(cycles, cycles[1:]):
            run = run + 1 if after == before + 1 else 1
            best = max(best, run)
        expect(best >= segments // 2, f"longest run of back-to-back headers is {best}")
    b.check(check)


@generator
def every_syn(b, count=3000):
    """Every header a SYN from a new source, one per cycle: every one gets a cookie and nothing is
    written."""
    start = b.setup()
    for index in range(count):
        conn = Connection("flood", b.rng.getrandbits(32), b.server_addr(b.rng.randrange(1, 200)),
                          b.rng.randrange(1024, 65536), 80)
        b.raw(start, b.packet(conn, SYN, b.rng.getrandbits(32), mss=b.rng.choice([536, 1460, 8960]),
                              wscale=b.rng.choice([None, 7, 14]), sack_ok=b.rng.random() < 0.5))
    b.reads(["CNT_HEADERS", "CNT_COOKIES_SENT", "OCCUPANCY"], start + count + 40)

    def check(result):
        expect(set(reasons_of(result)) == {"cookie sent"}, "a SYN got another verdict")
        expect(not result.events, "a SYN wrote a record")
        expect(result.accepts == list(range(result.accepts[0], result.accepts[0] + count)), "the input stalled")
    b.check(check)


@generator
def every_ack(b, count=3000):
    """Every header an ACK with a valid cookie of a new flow, one per cycle: one insert each."""
    start = b.setup()
    for index in range(count):
        conn = Connection("ack", b.rng.getrandbits(32), b.server_addr(b.rng.randrange(1, 200)),
                          b.rng.randrange(1024, 65536), 80)
        isn = b.rng.getrandbits(32)
        b.raw(start, b.packet(conn, ACK, isn + 1, b.cookie(conn, isn, 0, 1460, 7, True) + 1))
    b.reads(["CNT_HEADERS", "CNT_COOKIES_VALID", "CNT_OPENED", "OCCUPANCY"], start + count + 40)

    def check(result):
        expect(set(reasons_of(result)) == {"cookie valid"}, "an ACK got another verdict")
        expect(len(records(result, REC_INSERT)) == count, "not one insert per ACK")
    b.check(check)


@generator
def mixed_unprotected(b, connections=6):
    """Connections over IPv4 and IPv6 services with unprotected, non-TCP, fragment and inside-to-inside
    headers mixed in."""
    v6_prefix = 0x2001_0DB8 << 96
    start = b.setup(services=[{}, {"ipv4": False, "prefix": v6_prefix, "prefix_len": 32, "port_lo": 443,
                                   "port_hi": 443}])
    net = b.network(junk=True)
    for index in range(connections):
        if index % 2:
            conn = Connection(f"v6_{index}", 0x2A00_1450 << 96 | b.rng.getrandbits(64), v6_prefix | index,
                              b.rng.randrange(1024, 65536), 443, ipv4=False, start=start + 7 * index)
        else:
            conn = b.connection(f"v4_{index}", start + 7 * index)
        net.add(conn)
    for index in range(200):
        cycle = start + b.rng.randrange(0, 600)
        choice = index % 5
        src, dst = b.rng.getrandbits(32), b.server_addr(1)
        if choice == 0:
            packet = Packet(src, dst, 5000, 53, 0, protocol=17)
        elif choice == 1:
            packet = Packet(src, dst, 4000, 80, SYN, b.rng.getrandbits(32), tcp_present=False)
        elif choice == 2:
            packet = Packet(src, dst, 4000, 8080, SYN, b.rng.getrandbits(32))
        elif choice == 3:
            packet = Packet(SERVER_NET | 7, SERVER_NET | 8, 80, 80, ACK, 1, 1)
        else:
            packet = Packet(src, b.rng.getrandbits(128), 4000, 80, SYN, 1, ipv4=False)
        net.inject(cycle, packet, inside=choice == 3)
    expect_network(b)
    expect_reasons(b, "unprotected", "cookie valid", "established")



# maintenance side

def sw_op(b, op, tup, at=0, value=0, learned=False, ipv4=True, command_at=None):
    """Operand registers, then the command. Returns the cycle of the OP_CMD write."""
    client, server, client_port, server_port = tup
    for index in range(4):
        b.write(f"OP_CLIENT{index}", (client >> (32 * index)) & M32, at)
    for index in range(4):
        b.write(f"OP_SERVER{index}", (server >> (32 * index)) & M32, at)
    b.write("OP_PORTS", server_port << 16 | client_port, at)
    b.write("OP_VALUE", value, at)
    return b.write("OP_CMD", op | int(learned) << 4 | int(ipv4) << 5, command_at if command_at is not None else at)


def raw_tuple(conn):
    return conn.client_addr, conn.server_addr, conn.client_port, conn.server_port


def op_results(b, at):
    return b.reads(["OP_STATUS", "OP_RES_VALUE", "OP_RES_EXPIRY"], at)


def results_of(result, reg):
    return [entry for entry in result.axi if entry[0] == "R" and entry[4] == REG[reg]]


@generator
def sw_delete_in_flight(b, distances=(1, 2, 3, 5, 10, 19, 20, 21, 22, 25)):
    """A software delete of a flow injected one to 25 cycles after the ACK that inserts it, and a header
    of the flow right after a delete."""
    start = b.setup()
    at = start
    expected = []
    for distance in distances:
        conn = b.connection(f"d{distance}", start)
        isn = b.rng.getrandbits(32)
        ack_at = at + 60
        sw_op(b, 2, raw_tuple(conn), at, command_at=ack_at + distance - 1)
        b.raw(ack_at, b.packet(conn, ACK, isn + 1, b.cookie(conn, isn, 0, 1460, 7, True) + 1))
        op_results(b, ack_at + distance + 30)
        expected.append(conn.name)
        at = ack_at + distance + 60

    # a header one cycle behind the delete finds no entry
    conn = b.connection("behind", start)
    isn = b.rng.getrandbits(32)
    b.raw(at + 10, b.packet(conn, ACK, isn + 1, b.cookie(conn, isn, 0, 1460, 7, True) + 1))
    command = sw_op(b, 2, raw_tuple(conn), at + 40)
    b.raw(command + 2, b.packet(conn, ACK | PSH, isn + 1, 77))
    op_results(b, command + 40)
    b.reads(["OCCUPANCY", "CNT_RELEASE7"], command + 60)

    def check(result):
        causes = [r["cause"] for r in records(result, REC_RELEASE)]
        expect(causes == [7] * (len(distances) + 1), f"release causes {causes}")
        expect(reasons_of(result)[-1] == "bad cookie", "the header behind the delete found an entry")
    b.check(check)


@generator
def key_commit(b):
    """A key commit refused while a service protects and while an entry is present, then a clear, an
    accepted commit and cookies under the new key."""
    start = b.setup(SCAN_INTERVAL=4)
    conn = b.connection("old", start)
    isn = b.rng.getrandbits(32)
    b.raw(start, b.packet(conn, ACK, isn + 1, b.cookie(conn, isn, 0, 1460, 7, True) + 1))
    old_key = b.key
    new_key = b.rng.getrandbits(128)

    at = start + 40
    at = b.set_key(new_key, at)
    b.reads(["STICKY", "OCCUPANCY"], at + 2)
    b.write("SVC_CTRL0", service_words(mode=MODE_BYPASS)[0], at + 10)
    at = b.commit(at + 10)
    at = b.write("CTRL", 2, at + 30)
    b.reads(["STICKY", "STATUS"], at + 2)
    at = b.write("CTRL", 4, at + 10)
    b.reads(["STATUS", "OCCUPANCY"], at + 2)
    b.reads(["STATUS", "OCCUPANCY", "CNT_RELEASE8"], at + 100)
    at = b.write("STICKY", 4, at + 120)
    at = b.write("CTRL", 2, at + 2)
    b.reads(["STICKY"], at + 2)
    b.write("SVC_CTRL0", service_words()[0], at + 10)
    at = b.commit(at + 10)

    later = at + 40
    fresh = b.connection("new", start)
    isn = b.rng.getrandbits(32)
    b.key = old_key
    stale = b.cookie(fresh, isn, 0, 1460, 7, True)
    b.key = new_key
    b.raw(later, b.packet(fresh, SYN, isn, mss=1460, wscale=7, sack_ok=True))
    b.raw(later + 1, b.packet(fresh, ACK, isn + 1, stale + 1))
    b.raw(later + 2, b.packet(fresh, ACK, isn + 1, b.cookie(fresh, isn, 0, 1460, 7, True) + 1))

    def check(result):
        expect([ok for _, ok in result.trace["key"]] == [True, False, False, True],
               f"key commits {result.trace['key']}")
        expect(reasons_of(result)[-2:] == ["bad cookie", "cookie valid"], f"reasons {reasons_of(result)[-3:]}")
    b.check(check)


def transfer_connections(b, net, count, start, size, port=80, server=1, spacing=5, name="c"):
    conns = []
    for index in range(count):
        conn = b.connection(f"{name}{index}", start + spacing * index, server=server, request=size, response=size)
        conn.server_port = port
        conns.append(net.add(conn))
    return conns


@generator
def grace_protect(b, flood=300, grace_ms=400):
    """Established flows of a service in bypass mode are learned from their outbound headers when it
    moves to protect mode, while a spoofed ACK flood passes untracked and writes nothing; new
    connections get cookies."""
    start = b.setup(services=[{"mode": MODE_BYPASS}])
    net = b.network()
    old = transfer_connections(b, net, 4, start, 600_000)
    switch = start + 400
    b.write("GRACE_MS", grace_ms, switch)
    b.write("SVC_CTRL0", service_words()[0], switch)
    b.commit(switch)
    fresh = []
    for index in range(3):
        fresh.append(net.add(b.connection(f"new{index}", switch + 100 + 150 * index, request=3000, response=3000)))
    flood_tuples = set()
    for index in range(flood):
        client = 0xCB00_7100 | b.rng.getrandbits(8) | b.rng.getrandbits(8) << 8
        port = b.rng.randrange(1024, 65536)
        packet = Packet(client, b.server_addr(1), port, 80, ACK, b.rng.getrandbits(32), b.rng.getrandbits(32))
        flood_tuples.add((ipv4_mapped(client), port))
        net.inject(switch + 20 + 3 * index, packet)
    expect_network(b)
    expect_reasons(b, "grace pass", "learned", "bad cookie", "cookie valid")

    def check(result):
        inserts = records(result, REC_INSERT)
        expect(not [r for r in inserts if (r["client_addr"], r["client_port"]) in flood_tuples],
               "a spoofed ACK was inserted")
        learned = sorted((r["client_addr"], r["client_port"]) for r in inserts if r["cause"] == 1)
        expect(learned == sorted((ipv4_mapped(c.client_addr), c.client_port) for c in old),
               f"learned {len(learned)} flows, expected the {len(old)} established ones")
    b.check(check)


@generator
def protect_to_bypass(b):
    """Proxied flows keep being translated after their service moves to bypass mode; a new connection
    then passes untouched."""
    start = b.setup()
    net = b.network()
    transfer_connections(b, net, 3, start, 200_000)
    switch = start + 300
    b.write("SVC_CTRL0", service_words(mode=MODE_BYPASS)[0], switch)
    b.commit(switch)
    net.add(b.connection("after", switch + 200, request=3000, response=3000))
    expect_network(b)
    expect_reasons(b, "tracked", "untracked")


@generator
def service_added_and_drained(b, grace_ms=2000):
    """A service added in protect mode keeps its running connections through the grace period; another
    is drained in bypass mode and then removed."""
    start = b.setup(services=[{}])
    net = b.network()
    drained = transfer_connections(b, net, 2, start, 100_000, name="drain")
    added = transfer_connections(b, net, 3, start + 2, 300_000, port=81, name="added")
    commit_at = start + 300
    b.write("GRACE_MS", grace_ms, commit_at)
    b.service(1, commit_at, port_lo=81, port_hi=81)
    b.write("SVC_CTRL0", service_words(mode=MODE_BYPASS)[0], commit_at)
    b.commit(commit_at)
    late = b.connection("late", 0, request=2000, response=2000)

    # the service is disabled once its drained flows have ended, as the removal procedure says
    def remove(model, cycle):
        b.live_writes(model, cycle + 10, [("SVC_CTRL0", service_words(enable=False, mode=MODE_BYPASS)[0]),
                                          ("CTRL", 1)])
        late.start = cycle + 100
        net.add(late)
    net.when(lambda: all(conn.client.state == "CLOSED" and conn.server.state == "CLOSED" for conn in drained),
             remove)
    expect_network(b)
    expect_reasons(b, "learned", "grace pass", "tracked", "unprotected")

    def check(result):
        learned = [r for r in records(result, REC_INSERT) if r["cause"] == 1]
        expect(len(learned) == len(added), f"{len(learned)} learned inserts, expected {len(added)}")
        expect(drained[0].client.received == drained[0].response, "a drained flow broke")
    b.check(check)


@generator
def slot_length_commit(b):
    """A slot-length commit between a SYN and its ACK applies from the next advance, so no cookie
    already issued changes slot."""
    start = b.setup(SLOT_SEC=1)
    first = b.probe(start + 8100).trace["slot"][0]
    commit_at = first + 200
    b.write("SLOT_SEC", 4, commit_at)
    b.commit(commit_at)
    slots = b.probe(first + 6500).trace["slot"]
    second, third = slots[1], slots[2]
    b.note(f"slot advances at the end of cycles {first}, {second} and {third}")
    plan = [
        ("same_slot", first + 100, first + 500, 1, "cookie valid"),
        ("across_old_length", second - 100, second + 100, 1, "cookie valid"),
        ("long_slot", second + 300, third - 10, 2, "cookie valid"),
        ("across_new_length", third - 50, third + 50, 2, "cookie valid"),
        ("two_slots", second - 30, third + 80, 1, "bad cookie"),
    ]
    expected = {}
    for index, (name, syn_at, ack_at, slot, reason) in enumerate(plan):
        conn = b.connection(name, start)
        isn = b.rng.getrandbits(32)
        b.raw(syn_at + index, b.packet(conn, SYN, isn, mss=1460, wscale=7, sack_ok=True))
        b.raw(ack_at + index, b.packet(conn, ACK, isn + 1, b.cookie(conn, isn, slot, 1460, 7, True) + 1))
        expected[ack_at + index] = reason
    b.reads(["SLOT_NOW", "SLOT_SEC"], third + 100)

    def check(result):
        expect(result.trace["slot"][:3] == [first, second, third], f"slot advances {result.trace['slot'][:3]}")
        for _, item, verdict in verdicts(result):
            if item.cycle in expected:
                expect(REASONS[verdict["reason"]] == expected[item.cycle], f"ACK at {item.cycle}")
    b.check(check)


@generator
def service_commit_traffic(b, commits=12):
    """Service table commits every 150 cycles while one flow sends every cycle and others open."""
    start = b.setup(services=[{}, {"mode": MODE_LEARN, "port_lo": 81, "port_hi": 81}])
    net = b.network()
    busy = net.add(b.connection("busy", start, request=120_000, response=120_000))
    busy.client.mss = busy.server.mss = 200
    for index in range(commits):
        at = start + 200 + 150 * index
        b.write("SVC_ADVERTISE0", (7 + index % 3) << 16 | (1400 + 10 * index), at)
        b.write("SVC_CTRL2", service_words(enable=index % 2 == 0, port_lo=8080, port_hi=8080)[0], at)
        b.write("PORT_CLASS1", b.rng.getrandbits(32), at)
        b.commit(at)
        net.add(b.connection(f"open{index}", at + 10, request=1500, response=1500))
    expect_network(b)

    def check(result):
        expect(len(result.trace["commit"]) == commits + 1, f"{len(result.trace['commit'])} commits applied")
    b.check(check)


@generator
def time_wrap_and_step(b):
    """The time bus wraps through zero, then steps back by ten seconds and forward by five, while
    connections run; the millisecond clock goes on and counts the steps."""
    start = b.setup()
    inc = b.inc
    wrap_at = start + 300
    b.stim.lines = [line for line in b.stim.lines if line[0] != "T"]
    base = (-(wrap_at * inc)) & ((1 << 64) - 1)
    b.time(0, base, inc)
    back_at = start + 700
    b.time(back_at, (back_at * inc + base - 10_000_000_000) & ((1 << 64) - 1), inc)
    forward_at = start + 1100
    b.time(forward_at, (forward_at * inc + base - 5_000_000_000) & ((1 << 64) - 1), inc)
    net = b.network()
    transfer_connections(b, net, 3, start, 200_000)
    for cycle in (wrap_at + 5, back_at + 5, forward_at + 5):
        b.reads(["MS_NOW", "CNT_TIME_STEP", "STICKY"], cycle)
    expect_network(b)

    def check(result):
        expect(len(result.trace["step"]) == 2, f"steps {result.trace['step']}")
    b.check(check)


def tick_cycles(result):
    """Cycle in which the millisecond clock first reads each value."""
    return {ms + 1: cycle + 1 for ms, cycle in enumerate(result.trace["tick"])}


@generator
def expiry_each_phase(b, interval=4):
    """Entries expire in each phase and the scanner releases each within the bound, with the cause of
    its phase."""
    start = b.setup(services=[{}, {"mode": MODE_LEARN, "port_lo": 81, "port_hi": 81}], HANDSHAKE_MS=50,
                    IDLE_MS=120, CLOSE_MS=80, SCAN_INTERVAL=interval)
    opening = b.connection("opening", start)
    isn = b.rng.getrandbits(32)
    b.raw(start, b.packet(opening, ACK, isn + 1, b.cookie(opening, isn, 0, 1460, 7, True) + 1))
    for name, closing in (("open", False), ("closing", True)):
        conn = b.connection(name, start)
        isn = b.rng.getrandbits(32)
        cookie = b.cookie(conn, isn, 0, 1460, 7, True)
        b.raw(start + 5, b.packet(conn, ACK, isn + 1, cookie + 1))
        b.raw(start + 10, b.packet(conn, SYN | ACK, 5, isn + 1, inbound=False), inside=True)
        if closing:
            b.raw(start + 15, b.packet(conn, RST, isn + 1))
    learned = b.connection("learned", start)
    learned.server_port = 81
    b.raw(start + 20, b.packet(learned, ACK, 1, 1, inbound=False), inside=True)
    b.reads(["OCCUPANCY", "CNT_RELEASE0", "CNT_RELEASE1", "CNT_RELEASE2"], start + 400)
    bound = b.prof.scan_ops * interval + 35

    def check(result):
        releases = [(cycle, unpack_record(value)) for cycle, value in result.events
                    if value & 0xF == REC_RELEASE]
        expect(sorted(r["cause"] for _, r in releases) == [0, 0, 1, 2],
               f"release causes {[r['cause'] for _, r in releases]}")
        ticks = tick_cycles(result)
        for cycle, record in releases:
            expired = ticks[record["expiry"]]
            # the record leaves the FIFO one cycle after the table write
            expect(cycle - 1 - expired <= bound, f"released {cycle - 1 - expired} cycles after expiry, bound {bound}")
    b.check(check)


@generator
def sw_ops(b):
    """Software insert, read and delete of proxied and learned flows, an insert over a live entry, and
    refused commands."""
    v6_prefix = 0x2001_0DB8 << 96
    start = b.setup(services=[{}, {"ipv4": False, "prefix": v6_prefix, "prefix_len": 32, "port_lo": 443,
                                   "port_hi": 443, "mode": MODE_LEARN}])
    proxied = b.connection("proxied", start)
    learned = Connection("learned", 0x2A00_1450 << 96 | 99, v6_prefix | 5, 50000, 443, ipv4=False)
    missing = b.connection("missing", start)
    offset = b.rng.getrandbits(32)
    at = start
    at = sw_op(b, 1, raw_tuple(proxied), at, value=offset)
    op_results(b, at + 30)
    at = sw_op(b, 3, raw_tuple(proxied), at + 40)
    op_results(b, at + 30)
    at = sw_op(b, 1, raw_tuple(learned), at + 40, learned=True, ipv4=False)
    op_results(b, at + 30)
    b.raw(at + 40, b.packet(proxied, ACK | PSH, 1000, 2000))
    b.raw(at + 41, b.packet(proxied, ACK | PSH, 3000, 1001, inbound=False), inside=True)
    b.raw(at + 42, b.packet(learned, ACK, 10, 20))
    b.raw(at + 43, b.packet(learned, ACK, 20, 11, inbound=False), inside=True)
    at = sw_op(b, 1, raw_tuple(proxied), at + 60, value=offset ^ 0xFFFF)
    op_results(b, at + 30)
    at = b.write("OP_CMD", 3 | 1 << 5, at + 40)
    op_results(b, at + 30)
    b.write("OP_CMD", 3 | 1 << 5, at + 2)
    b.write("OP_CMD", 0, at + 40)
    b.write("OP_CMD", 4, at + 42)
    at = sw_op(b, 2, raw_tuple(learned), at + 50, ipv4=False)
    op_results(b, at + 30)
    at = sw_op(b, 3, raw_tuple(learned), at + 40, ipv4=False)
    op_results(b, at + 30)
    at = sw_op(b, 2, raw_tuple(missing), at + 40)
    op_results(b, at + 30)

    # a software insert over an OPENING entry makes it OPEN with the given offset
    opening = b.connection("opening", start)
    isn = b.rng.getrandbits(32)
    b.raw(at + 40, b.packet(opening, ACK, isn + 1, b.cookie(opening, isn, 0, 1460, 7, True) + 1))
    at = sw_op(b, 1, raw_tuple(opening), at + 60, value=0x55AA)
    op_results(b, at + 30)
    b.raw(at + 40, b.packet(opening, ACK | PSH, isn + 1, 5))
    b.reads(["OCCUPANCY", "CNT_RELEASE7", "STATUS"], at + 80)

    def check(result):
        results = [(value >> 4) & 7 for _, _, _, value, _ in results_of(result, "OP_STATUS")]
        expect(results == [0, 0, 0, 2, 0, 0, 1, 1, 2], f"op results {results}")
        forwarded = [v["value"] for _, _, v in verdicts(result) if v["action"] == 5]
        expect(forwarded[:2] == [offset, offset], f"offsets {forwarded}")
        responses = [entry[2] for entry in result.axi if entry[0] == "B"]
        expect(responses.count(2) == 3, f"{responses.count(2)} refused writes, expected 3")
    b.check(check)


@generator
def event_backpressure(b, count=200, stall=800):
    """The collector stalls while inserts and scan releases produce records: the FIFO fills, the loss is
    counted and sticky, scan ops wait for room, and the FIFO drains when ready returns."""
    start = b.setup(HANDSHAKE_MS=100, SCAN_INTERVAL=4)
    b.ready(start + 5, event=0)
    for index in range(count):
        conn = Connection("ack", b.rng.getrandbits(32), b.server_addr(b.rng.randrange(1, 200)),
                          b.rng.randrange(1024, 65536), 80)
        isn = b.rng.getrandbits(32)
        b.raw(start + 10 + 2 * index, b.packet(conn, ACK, isn + 1, b.cookie(conn, isn, 0, 1460, 7, True) + 1))
    b.reads(["CNT_EVT_LOSS", "STICKY", "CNT_SCAN_WAIT"], start + stall - 20)
    b.ready(start + stall, event=1)
    b.write("STICKY", 1, start + stall + 200)
    b.reads(["CNT_EVT_LOSS", "STICKY", "CNT_SCAN_WAIT"], start + stall + 210)

    def check(result):
        expect(len(result.lost) == count - b.prof.efifo_depth, f"{len(result.lost)} records lost")
    b.check(check)


@generator
def pairs_long_run(b, connections=60):
    """Many connections open and close; with the collector keeping up every insert has exactly one
    later release of the same sub-table, set and way, and the table ends empty."""
    start = b.setup(HANDSHAKE_MS=300, IDLE_MS=400, CLOSE_MS=80, SCAN_INTERVAL=4)
    net = b.network()
    for index in range(connections):
        conn = b.connection(f"c{index}", start + 40 * index, request=b.rng.choice([500, 3000, 20000]),
                            response=b.rng.choice([500, 3000, 20000]))
        if index % 7 == 3:
            conn.expect = "reset"
            net.add(conn).server.abort_after = 200
        else:
            net.add(conn)
    end = start + 40 * connections + 2 * b.prof.scan_ops * 4 + 2000
    b.reads(["OCCUPANCY", "CNT_LEARNED", "CNT_RELEASE0", "CNT_RELEASE2"], end)
    expect_network(b)

    def check(result):
        state = {}
        for value in (value for _, value in result.events):
            record = unpack_record(value)
            place = (record["subtable"], record["set"], record["way"])
            if record["kind"] == REC_INSERT:
                expect(not state.get(place), f"insert into {place} before its release")
                state[place] = True
            elif record["kind"] == REC_RELEASE:
                expect(state.get(place), f"release of {place} without an insert")
                state[place] = False
        expect(not any(state.values()), "an insert without a release at the end")
    b.check(check)


@generator
def regmap(b):
    """Reset values, ranges, refusals and read-back of the register map."""
    names = ["ID", "STATUS", "STICKY", "CTRL", "HANDSHAKE_MS", "IDLE_MS", "CLOSE_MS", "GRACE_MS", "SLOT_SEC",
             "SCAN_INTERVAL", "KEY0", "MSS_TABLE0", "MSS_TABLE7", "PORT_CLASS0", "SVC_CTRL0", "SVC_PORTS15",
             "SVC_ADVERTISE3", "SVC_PREFIX3_9", "OP_CMD", "OP_STATUS", "OCCUPANCY", "MS_NOW", "SLOT_NOW",
             "CNT_HEADERS", "CNT_RELEASE8", "CNT_DROP_CLIENT_RESET"]
    b.time(0, TIME_BASE_NS, 1_000_000)
    b.reads(names, 0)
    b.read(0x0F0, 0)
    b.read(0x4FC, 0)
    at = 80
    bad = [("HANDSHAKE_MS", 0), ("IDLE_MS", 1 << 31), ("SLOT_SEC", 0), ("SLOT_SEC", 65), ("SCAN_INTERVAL", 3),
           ("SCAN_INTERVAL", 2049), ("SVC_CTRL0", 3 << 1), ("SVC_CTRL1", 1 | 1 << 3 | 33 << 8),
           ("SVC_CTRL2", 1 | 129 << 8), ("SVC_ADVERTISE0", 15 << 16), ("OP_CMD", 0), ("OP_CMD", 5),
           ("ID", 1), ("OCCUPANCY", 1), ("CNT_HEADERS", 0), (0x0F0, 1)]
    for reg, value in bad:
        b.write(reg, value, at)
    b.write("HANDSHAKE_MS", 77, at, strb=0x3)
    good = [("HANDSHAKE_MS", 1), ("IDLE_MS", (1 << 31) - 1), ("CLOSE_MS", 12345), ("GRACE_MS", 0),
            ("SLOT_SEC", 64), ("SCAN_INTERVAL", 2048), ("MSS_TABLE3", 0xABCD1234), ("PORT_CLASS7", 0xDEADBEEF),
            ("SVC_CTRL5", 0xFFFF_2005), ("SVC_CTRL6", 1 | 1 << 3 | 32 << 8), ("SVC_CTRL7", 128 << 8 | 4),
            ("SVC_PORTS5", 0x1234_5678), ("SVC_ADVERTISE5", 0xFFF_EFFFF), ("SVC_PREFIX2_5", 0xCAFEF00D),
            ("KEY1", 0x1111), ("OP_PORTS", 0xFFFF0001), ("OP_VALUE", 0x8000_0000), ("OP_CLIENT3", 7)]
    for reg, value in good:
        b.write(reg, value, at)
    b.reads([reg for reg, _ in bad + good if isinstance(reg, str)], at + 120)
    at = b.write("CTRL", 1, at + 200)
    b.write("CTRL", 1, at + 1)
    b.write("CTRL", 1, at + 1)
    b.reads(["STATUS"], at + 10)
    b.write("STICKY", 7, at + 20)
    b.reads(["STATUS", "STICKY"], 1200)


@generator
def verdict_backpressure(b):
    """Verdict ready drops in back-to-back traffic: the verdict FIFO holds what is in flight, the input
    closes until it is empty, and nothing is lost or reordered."""
    start = b.setup()
    net = b.network()
    transfer_connections(b, net, 3, start, 60_000)
    for index in range(400):
        conn = Connection("syn", b.rng.getrandbits(32), b.server_addr(3), b.rng.randrange(1024, 65536), 80)
        net.inject(start + 200 + index, b.packet(conn, SYN, b.rng.getrandbits(32), mss=1460))
    for begin, length in ((start + 250, 10), (start + 300, 1), (start + 320, 40), (start + 500, 3),
                          (start + 700, 25)):
        b.ready(begin, verdict=0)
        b.ready(begin + length, verdict=1)
    expect_network(b)


@generator
def reset_in_traffic(b):
    """A reset in mid-traffic, a register access in the first cycle after it, and the proxy configured
    and working again."""
    start = b.setup()
    for index in range(25):
        conn = b.connection(f"a{index}", start)
        isn = b.rng.getrandbits(32)
        b.raw(start + index, b.packet(conn, ACK, isn + 1, b.cookie(conn, isn, 0, 1460, 7, True) + 1))
    reset_at = start + 25
    b.stim.rst(reset_at, 5)
    first = reset_at + 5
    b.wnext = b.rnext = first
    b.read("STATUS", first)
    b.read("OCCUPANCY", first)
    b.key = b.rng.getrandbits(128)
    b.set_key(b.key, first)
    b.write("PORT_CLASS0", 0xFFFF, first)
    b.write("GRACE_MS", 0, first)
    b.service(0, first)
    at = b.commit(first)
    again = max(at + 40, first + b.prof.init_done_cycle + 4)
    for index in range(20):
        conn = b.connection(f"b{index}", start)
        isn = b.rng.getrandbits(32)
        b.raw(again + index, b.packet(conn, SYN, isn, mss=1460))
        b.raw(again + 40 + index, b.packet(conn, ACK, isn + 1, b.cookie(conn, isn, 0, 1460, None, False) + 1))
    b.reads(["OCCUPANCY", "CNT_HEADERS", "CNT_OPENED"], again + 120)

    def check(result):
        expect(reasons_of(result)[-20:] == ["cookie valid"] * 20, "no insert after the reset")
    b.check(check)


@generator
def random_mix(b, connections=30, spoofed=400, sw=6, commits=3):
    """Connections with random options and random spoofed headers over services in every mode, with
    software reads and configuration commits in between."""
    modes = [MODE_PROTECT, MODE_LEARN, MODE_BYPASS]
    services = [{"mode": modes[index], "port_lo": 80 + index, "port_hi": 80 + index} for index in range(3)]
    start = b.setup(services=services, HANDSHAKE_MS=400, IDLE_MS=3000, CLOSE_MS=300, SCAN_INTERVAL=16)
    net = b.network(junk=True)
    conns = []
    for index in range(connections):
        conn = b.connection(f"c{index}", start + b.rng.randrange(0, 1500), server=b.rng.randrange(1, 6),
                            client_mss=b.rng.choice([None, 536, 1300, 1460, 9000]),
                            client_wscale=b.rng.choice([None, 0, 7, 14, 15]), client_sack=b.rng.random() < 0.5,
                            request=b.rng.choice([0, 100, 4000, 30000]), response=b.rng.choice([0, 100, 4000, 30000]))
        conn.server_port = 80 + b.rng.randrange(0, 3)
        conns.append(net.add(conn))
    for index in range(spoofed):
        victim = b.rng.choice(conns)
        flags = b.rng.choice([SYN, ACK, RST, ACK | FIN, FIN, SYN | ACK, ACK | PSH])
        inside = b.rng.random() < 0.1
        # never the exact tuple of a connection, whose OPENING entry an RST would rightly release
        port = (victim.client_port + b.rng.randrange(1, 1000)) & 0xFFFF
        packet = Packet(victim.client_addr if b.rng.random() < 0.5 else b.rng.getrandbits(32), victim.server_addr,
                        port, victim.server_port, flags, b.rng.getrandbits(32), b.rng.getrandbits(32))
        if inside:
            packet = Packet(packet.dst, packet.src, packet.dst_port, packet.src_port, flags, packet.seq, packet.ack)
        net.inject(start + b.rng.randrange(0, 2500), packet, inside)
    for index in range(sw):
        victim = b.rng.choice(conns)
        op_results(b, sw_op(b, 3, raw_tuple(victim), start + 300 * index + 100) + 40)
    for index in range(commits):
        at = start + 700 * index + 350
        b.write("SVC_ADVERTISE0", 1300 + index, at)
        b.commit(at)
    expect_network(b)



@generator
def state_table_cells(b):
    """Scripted headers that walk the cells no closed-loop scenario reaches: SYN, other and outbound
    headers on OPENING, other headers on OPEN, PASSTHRU and CLOSING, the return from a CLOSING reached
    by an RST, a valid cookie on it, and OPENING after a move to bypass."""
    start = b.setup(services=[{}, {"mode": MODE_LEARN, "port_lo": 81, "port_hi": 81}])
    at = [start]

    def send(packet, inside=False, gap=4):
        b.raw(at[0], packet, inside)
        at[0] += gap

    proxied = b.connection("proxied", start)
    isn = b.rng.getrandbits(32)
    cookie = b.cookie(proxied, isn, 0, 1460, 7, True)
    server_isn = b.rng.getrandbits(32)
    inbound = lambda flags, seq=isn + 1, ack=cookie + 1: b.packet(proxied, flags, seq, ack)
    outbound = lambda flags, seq=server_isn + 1, ack=isn + 1: b.packet(proxied, flags, seq, ack, inbound=False)
    send(inbound(ACK))
    send(inbound(SYN, isn), gap=4)
    send(inbound(FIN))
    send(inbound(SYN | ACK))
    send(outbound(ACK), inside=True)
    send(outbound(SYN | ACK, server_isn), inside=True)
    send(inbound(FIN, ack=0))
    send(inbound(RST))
    send(inbound(ACK | PSH, ack=cookie + 9))
    send(inbound(RST))
    send(inbound(FIN, ack=0))
    send(inbound(RST))
    send(outbound(SYN | ACK, server_isn), inside=True)
    send(inbound(RST))
    send(outbound(ACK | PSH), inside=True)
    send(inbound(ACK | FIN, ack=cookie + 9))
    send(outbound(ACK | FIN), inside=True)
    send(inbound(FIN, ack=0))
    send(outbound(SYN | ACK, server_isn), inside=True)
    send(inbound(ACK, ack=cookie + 9))

    # a valid cookie reuses a way that an RST moved to CLOSING
    again = b.connection("again", start)
    isn2 = b.rng.getrandbits(32)
    cookie2 = b.cookie(again, isn2, 0, 1460, 7, True)
    send(b.packet(again, ACK, isn2 + 1, cookie2 + 1))
    send(b.packet(again, SYN | ACK, 99, isn2 + 1, inbound=False), inside=True)
    send(b.packet(again, RST, isn2 + 1))
    send(b.packet(again, ACK, isn2 + 1, cookie2 + 1))

    learned = b.connection("learned", start)
    learned.server_port = 81
    send(b.packet(learned, ACK, 500, 600, inbound=False), inside=True)
    send(b.packet(learned, SYN, 5))
    send(b.packet(learned, FIN, 601, 0))
    send(b.packet(learned, SYN | ACK, 500, 601, inbound=False), inside=True)
    send(b.packet(learned, RST, 601))
    send(b.packet(learned, ACK, 601, 501))

    # OPENING entries of a service that has moved to bypass mode
    late = b.connection("late", start)
    isn3 = b.rng.getrandbits(32)
    cookie3 = b.cookie(late, isn3, 0, 1460, 7, True)
    send(b.packet(late, ACK, isn3 + 1, cookie3 + 1))
    b.write("SVC_CTRL0", service_words(mode=MODE_BYPASS)[0], at[0])
    at[0] = b.commit(at[0]) + 30
    send(b.packet(late, SYN, isn3))
    send(b.packet(late, ACK, isn3 + 1, cookie3 + 1))
    b.reads(["OCCUPANCY", "CNT_RELEASE5", "CNT_DROP_OPENING"], at[0] + 40)

    expected = ["cookie valid", "SYN on opening", "opening", "opening", "opening", "established", "tracked",
                "tracked", "tracked", "tracked", "tracked", "tracked", "establish again", "tracked", "tracked",
                "tracked", "tracked", "tracked", "tracked", "tracked",
                "cookie valid", "established", "tracked", "reused",
                "learned", "SYN on tracked", "tracked", "tracked", "tracked", "tracked",
                "cookie valid", "untracked", "opening"]

    def check(result):
        expect(reasons_of(result) == expected, f"reasons {reasons_of(result)}")
    b.check(check)


@generator
def refresh_rule(b, idle_ms=800, close_ms=400):
    """Headers of an OPEN and of a CLOSING flow refresh the expiry only when less than seven eighths of
    the timeout remains; software reads show the expiry after each."""
    start = b.setup(IDLE_MS=idle_ms, CLOSE_MS=close_ms)
    conn = b.connection("flow", start)
    isn = b.rng.getrandbits(32)
    cookie = b.cookie(conn, isn, 0, 1460, 7, True)
    b.raw(start, b.packet(conn, ACK, isn + 1, cookie + 1))
    b.raw(start + 4, b.packet(conn, SYN | ACK, 7, isn + 1, inbound=False), inside=True)
    at = start + 10
    for step in (50, idle_ms // 8 - 3, 10, idle_ms // 8 + 5, 1):
        at += step
        b.raw(at, b.packet(conn, ACK | PSH, isn + 1, cookie + 1))
        at = op_results(b, sw_op(b, 3, raw_tuple(conn), at + 2) + 30) + 4
    b.raw(at, b.packet(conn, RST, isn + 1))
    for step in (20, close_ms // 8 + 2, 3):
        at += step
        b.raw(at, b.packet(conn, RST, isn + 1))
        at = op_results(b, sw_op(b, 3, raw_tuple(conn), at + 2) + 30) + 4
    b.reads(["OCCUPANCY"], at + 20)



@generator
def fuzz(b, flows=9, cycles=6000, busy=0.85, sw_every=150, inc=250_000):
    """Random headers of a few flows in almost every cycle, with timeouts short enough that entries
    expire, are reused and are replaced while scan ops and software ops take the free cycles. Every
    item of a flow meets the items in flight on its own sets at every distance."""
    services = [{}, {"mode": MODE_LEARN, "port_lo": 81, "port_hi": 81},
                {"mode": MODE_BYPASS, "port_lo": 82, "port_hi": 82}]
    start = b.setup(services=services, inc=inc, HANDSHAKE_MS=40, IDLE_MS=60, CLOSE_MS=30, SCAN_INTERVAL=4)
    rng = b.rng
    table = []
    for index in range(flows):
        conn = b.connection(f"f{index}", start, server=rng.randrange(1, 4))
        conn.server_port = 80 if index % 3 else 80 + (index // 3) % 3
        isn = rng.getrandbits(32)
        options = [(1460, 7, True), (536, None, False)]
        cookies = [b.cookie(conn, isn, 0, *option) for option in options]
        table.append((conn, isn, cookies, rng.getrandbits(32)))
    at = start
    next_sw = start + sw_every
    while at < start + cycles:
        if at >= next_sw:
            conn, isn, cookies, server_isn = rng.choice(table)
            op = rng.choice([1, 1, 2, 2, 3])
            command = sw_op(b, op, raw_tuple(conn), at, value=rng.getrandbits(32), learned=rng.random() < 0.3)
            op_results(b, command + 26)
            b.reads(["OCCUPANCY", "CNT_REFUSED"], command + 30)
            next_sw = command + sw_every
        if rng.random() < busy:
            conn, isn, cookies, server_isn = rng.choice(table)
            cookie = rng.choice(cookies)
            kind = rng.randrange(12)
            inside = kind >= 7
            if kind == 0:
                packet = b.packet(conn, SYN, isn, mss=1460, wscale=7, sack_ok=True)
            elif kind in (1, 2):
                packet = b.packet(conn, ACK, isn + 1, cookie + 1)
            elif kind == 3:
                packet = b.packet(conn, ACK | PSH, isn + 1 + rng.randrange(0, 3000),
                                  cookie + 1 + rng.randrange(0, 3000))
            elif kind == 4:
                packet = b.packet(conn, ACK | FIN, isn + 1, cookie + 1 + rng.randrange(0, 3000))
            elif kind == 5:
                packet = b.packet(conn, RST, isn + 1)
            elif kind == 6:
                packet = b.packet(conn, rng.choice([FIN, SYN | ACK, 0]), isn + 1, 0)
            elif kind == 7:
                packet = b.packet(conn, SYN | ACK, server_isn, isn + 1, inbound=False)
            elif kind in (8, 9):
                packet = b.packet(conn, ACK | PSH, server_isn + 1, isn + 1, inbound=False)
            elif kind == 10:
                packet = b.packet(conn, ACK | FIN, server_isn + 1, isn + 1, inbound=False)
            else:
                packet = b.packet(conn, RST, server_isn + 1, 0, inbound=False)
            b.raw(at, packet, inside)
        at += 1
    b.reads(["OCCUPANCY", "CNT_HEADERS", "CNT_REFUSED", "CNT_OPENED", "CNT_ESTABLISHED", "CNT_LEARNED"],
            start + cycles + 400)

    def check(result):
        seen = set(reasons_of(result))
        for reason in ("cookie valid", "established", "tracked", "learned", "reused", "client reset",
                       "server reset"):
            expect(reason in seen, f"no verdict with reason {reason}")
        causes = {r["cause"] for r in records(result, REC_RELEASE)}
        # a full-size pass takes longer than the run, so only the small table shows scan releases
        wanted = {0, 1, 2, 7} if b.prof.sets == 1 else {5, 7}
        expect(wanted <= causes, f"release causes {sorted(causes)}")
    b.check(check)




@generator
def commit_window(b, rounds=4):
    """Commits of the advertised MSS while a SYN is accepted in every cycle, a second commit written
    while the first waits, and STATUS read every other cycle, so the cycle in which each commit applies
    shows in the verdicts and in the reads."""
    start = b.setup()
    span = 60 * rounds + 200
    for index in range(span):
        conn = Connection("syn", b.rng.getrandbits(32), b.server_addr(2), b.rng.randrange(1024, 65536), 80)
        b.raw(start + index, b.packet(conn, SYN, b.rng.getrandbits(32), mss=1460))
    for index in range(rounds):
        at = start + 40 + 60 * index
        b.write("SVC_ADVERTISE0", 7 << 16 | (1000 + 2 * index), at)
        b.commit(at)
        b.write("SVC_ADVERTISE0", 7 << 16 | (1001 + 2 * index), at)
        b.commit(at)
        for offset in range(0, 50, 2):
            b.read("STATUS", at + offset)

    def check(result):
        expect(len(result.trace["commit"]) == 1 + 2 * rounds, f"commits {result.trace['commit']}")
        gaps = [after - before for before, after in zip(result.trace["commit"][1:], result.trace["commit"][2:])]
        expect(any(gap <= b.prof.bank_stages + 2 for gap in gaps), f"no commit waited on the other bank: {gaps}")
    b.check(check)


@generator
def key_commit_races(b):
    """Key commits refused while items of the older bank are in flight after a configuration commit and
    while a software op is busy, and accepted once both are over."""
    start = b.setup(services=[{"mode": MODE_BYPASS}], SCAN_INTERVAL=2048)
    key = b.rng.getrandbits(128)
    for word in range(4):
        b.write(f"KEY{word}", (key >> (32 * word)) & M32, start)
    for index in range(120):
        conn = Connection("pass", b.rng.getrandbits(32), b.server_addr(2), b.rng.randrange(1024, 65536), 80)
        b.raw(start + 20 + index, b.packet(conn, ACK, 1, 1))
    commit = b.commit(start + 40)
    b.write("CTRL", 2, commit + 2)
    b.write("CTRL", 2, commit + 12)
    conn = b.connection("op", start)
    command = sw_op(b, 3, raw_tuple(conn), start + 80)
    b.write("CTRL", 2, command + 2)
    b.write("STICKY", 4, command + 60)
    b.write("CTRL", 2, command + 80)
    b.reads(["STICKY", "STATUS"], command + 90)

    def check(result):
        expect([ok for _, ok in result.trace["key"]] == [True, False, False, False, True],
               f"key commits {result.trace['key']}")
    b.check(check)



@generator
def grace_edges(b, grace_ms=20):
    """Failing ACKs in every cycle around the start and the end of a short grace period, with STATUS read
    every other cycle, pin the cycles in which the grace flag rises and falls."""
    start = b.setup(services=[{"mode": MODE_BYPASS}], grace_ms=grace_ms)
    commit_at = start + 20
    b.write("SVC_CTRL0", service_words()[0], commit_at)
    at = b.commit(commit_at)
    for index in range(grace_ms + 60):
        conn = Connection("ack", b.rng.getrandbits(32), b.server_addr(2), b.rng.randrange(1024, 65536), 80)
        b.raw(at - 10 + index, b.packet(conn, ACK, 5, b.rng.getrandbits(32)))
    for offset in range(-6, grace_ms + 40, 2):
        b.read("STATUS", at + offset)

    def check(result):
        reasons = reasons_of(result)
        expect(reasons.count("grace pass") == grace_ms, f"{reasons.count('grace pass')} grace passes")
    b.check(check)


@generator
def clear_full(b, flows=200):
    """A clear requested in the middle of a pass waits for the next pass boundary and releases every
    entry, live or not; a second request during the clear pass asks for one more pass."""
    start = b.setup(SCAN_INTERVAL=4, HANDSHAKE_MS=1_000_000)
    for index in range(flows):
        conn = Connection("ack", b.rng.getrandbits(32), b.server_addr(b.rng.randrange(1, 200)),
                          b.rng.randrange(1024, 65536), 80)
        isn = b.rng.getrandbits(32)
        b.raw(start + 2 * index, b.packet(conn, ACK, isn + 1, b.cookie(conn, isn, 0, 1460, 7, True) + 1))
    pass_cycles = b.prof.scan_ops * 4
    request = b.write("CTRL", 4, start + pass_cycles // 3)
    b.reads(["STATUS", "OCCUPANCY"], request + 2)
    b.write("CTRL", 4, request + pass_cycles)
    b.reads(["STATUS", "OCCUPANCY", "CNT_RELEASE8"], request + 2 * pass_cycles)
    b.reads(["STATUS", "OCCUPANCY", "CNT_RELEASE8"], request + 4 * pass_cycles)

    def check(result):
        clears = [r for r in records(result, REC_RELEASE) if r["cause"] == 8]
        expect(len(clears) == flows, f"{len(clears)} releases by the clear")
        clear_ops = [cycle for cycle, _, clear in result.trace["scan"] if clear]
        expect(len(clear_ops) == 2 * b.prof.scan_ops, f"{len(clear_ops)} scan ops of clear passes")
    b.check(check)


@generator
def time_step_edges(b):
    """Bus steps at the limit: a difference of exactly one millisecond in every cycle ticks, one
    nanosecond more is a step, and so is one nanosecond back."""
    start = b.setup()
    lines = [line for line in b.stim.lines if line[0] != "T"]
    b.stim.lines = lines
    inc = 1_000_000
    b.time(0, TIME_BASE_NS, inc)
    at = start + 20
    base = TIME_BASE_NS + at * inc
    # one nanosecond over the limit, then one nanosecond back, then a slower bus
    b.time(at, base + 1, inc)
    b.time(at + 10, base + 9 * inc, inc)
    b.time(at + 20, base + 18 * inc + 500_000, 500_000)
    for offset in range(-2, 40, 2):
        b.reads(["MS_NOW", "CNT_TIME_STEP"], at + offset)

    def check(result):
        steps = [cycle - at for cycle in result.trace["step"]]
        expect(steps == [0, 10], f"steps at {steps}")
    b.check(check)


@generator
def sw_during_init(b):
    """A software op written while initialization runs waits for it to end, and reads during
    initialization return their values."""
    b.time(0, TIME_BASE_NS, 1_000_000)
    conn = b.connection("early", 0)
    command = sw_op(b, 1, raw_tuple(conn), 0, value=0xABCD)
    b.reads(["STATUS", "OP_STATUS"], command + 2)
    b.reads(["STATUS", "OP_STATUS", "OCCUPANCY"], b.prof.init_done_cycle - 4)
    b.reads(["STATUS", "OP_STATUS", "OP_RES_VALUE", "OCCUPANCY"], b.prof.init_done_cycle + 24)

    def check(result):
        expect(result.trace["sw"] == [b.prof.init_done_cycle], f"op injected in {result.trace['sw']}")
    b.check(check)


@generator
def flood(b, headers=200_000, syns=150_000, acks=30_000, connections=1000, established=8, grace_ms=3000):
    """The flood trace of the proxy's requirements. Established flows of a service in bypass mode are
    learned in the grace period of its move to protect mode, then spoofed SYNs from random sources and
    ACKs with random numbers take most cycles while legitimate connections open and carry data both
    ways."""
    start = b.setup(services=[{"mode": MODE_BYPASS}])
    net = b.network()
    rng = b.rng
    old = transfer_connections(b, net, established, start, 100_000, name="established")
    switch = start + 400
    b.write("GRACE_MS", grace_ms, switch)
    b.write("SVC_CTRL0", service_words()[0], switch)
    b.commit(switch)

    # legitimate connections spread over the flood, which takes every cycle that they leave free
    fresh = []
    for index in range(connections):
        conn = b.connection(f"c{index}", switch + 200 + index * headers // connections,
                            server=rng.randrange(1, 51), request=rng.choice([200, 1460, 3000]),
                            response=rng.choice([500, 2920, 6000]))
        fresh.append(net.add(conn))
    spoofed = [SYN] * syns + [ACK] * acks
    rng.shuffle(spoofed)
    spoof_tuples = set()
    packets = []
    for flags in spoofed:
        client = rng.getrandbits(32)
        port = rng.randrange(1024, 65536)
        spoof_tuples.add((ipv4_mapped(client), port))
        packets.append(Packet(client, b.server_addr(rng.randrange(1, 51)), port, 80, flags, rng.getrandbits(32),
                              rng.getrandbits(32) if flags == ACK else 0, mss=1460 if flags == SYN else None))
    flood_at = switch + 100
    net.fill(flood_at, packets)
    b.reads(["CNT_HEADERS", "CNT_COOKIES_SENT", "CNT_COOKIES_VALID", "CNT_COOKIES_FAILED", "CNT_LEARNED",
             "CNT_DROP_BAD_COOKIE", "OCCUPANCY"], flood_at + headers + 3000)
    expect_network(b)

    def check(result):
        expect(len(result.accepts) >= headers, f"{len(result.accepts)} headers, expected {headers}")
        inserts = records(result, REC_INSERT)
        admitted = [r for r in inserts if (r["client_addr"], r["client_port"]) in spoof_tuples]
        expect(len(admitted) <= 1, f"{len(admitted)} random ACKs admitted")
        learned = {(r["client_addr"], r["client_port"]) for r in inserts if r["cause"] == 1}
        expect(learned == {(ipv4_mapped(c.client_addr), c.client_port) for c in old},
               f"{len(learned)} learned flows, expected {len(old)}")
        b.note(f"{len(result.accepts)} headers, {len(fresh)} connections, {len(admitted)} random ACK admitted")
    b.check(check)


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
