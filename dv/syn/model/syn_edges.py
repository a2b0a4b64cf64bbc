import syn_sip
from syn_model import make_cookie, mss_index
from syn_params import (
    M32, FIN, SYN, RST, ACK, PSH, MODE_BYPASS, MODE_LEARN, MODE_PROTECT, MSS_TABLE_RESET, REG, REASONS,
    ACT_PASS, ACT_DROP, ACT_SYNACK, ACT_OPEN, ACT_ESTABLISH, ACT_FORWARD, ACT_RESET, ROW_NONE, COL_NONE,
    REC_INSERT, REC_RELEASE, REC_OVERFLOW, ipv4_mapped, make_desc, parse_desc,
)
from syn_scenarios import (
    CLIENT_PORT, SERVER_NET, SERVER_PORT, TIME_BASE_NS, expect, generator, op_results, raw_tuple, reasons_of,
    records, results_of, service_words, sw_op, verdicts,
)
from syn_tcp import Connection, Packet

REASON_ACTIONS = {
    "unprotected": {ACT_PASS}, "spoofed": {ACT_DROP}, "untracked": {ACT_PASS}, "cookie sent": {ACT_SYNACK},
    "cookie valid": {ACT_OPEN}, "table full": {ACT_DROP}, "bad cookie": {ACT_DROP}, "grace pass": {ACT_PASS},
    "no flow": {ACT_DROP}, "invalid": {ACT_DROP}, "opening": {ACT_DROP}, "open again": {ACT_OPEN},
    "SYN on opening": {ACT_SYNACK}, "client reset": {ACT_DROP}, "established": {ACT_ESTABLISH},
    "establish again": {ACT_ESTABLISH}, "server reset": {ACT_RESET}, "learned": {ACT_PASS},
    "learn refused": {ACT_PASS}, "tracked": {ACT_FORWARD, ACT_PASS}, "SYN on tracked": {ACT_FORWARD, ACT_PASS},
    "reused": {ACT_OPEN}, "SYN on closing": {ACT_SYNACK},
}

URG = 0x20
V6_NET = 0x2001_0DB8 << 96


def header_row(flags, outbound):
    syn, ack, rst = bool(flags & SYN), bool(flags & ACK), bool(flags & RST)
    if outbound:
        return 5 if rst else 4 if syn and ack else 6
    if rst:
        return 2
    if syn and not ack:
        return 0
    return 1 if ack and not syn else 3


def option_byte(mss_table, desc):
    index = 0
    if desc.mss_present:
        for position, entry in enumerate(mss_table):
            if entry <= desc.mss:
                index = position
    shift = min(desc.wscale, 14) if desc.wscale_present else 15
    return index << 5 | shift << 1 | int(desc.sack_ok)


def inbound_tuple(desc):
    if desc.ipv4:
        return ipv4_mapped(desc.src), ipv4_mapped(desc.dst), desc.src_port, desc.dst_port
    return desc.src, desc.dst, desc.src_port, desc.dst_port


def expect_contract(b, advertise=None, mss_table_at=None, check_mac=True):
    """Verdict fields of every action, recomputed from the descriptor, and the cookie of a SYNACK from the
    flow with the scenario's key."""
    advertise = advertise if advertise is not None else {0: (1460, 7)}
    mss_table_at = mss_table_at or (lambda item: b.mss_table)

    def check(result):
        for _, item, v in verdicts(result):
            desc = parse_desc(item.desc)
            reason = REASONS[v["reason"]]
            action = v["action"]
            where = f"header at {item.cycle} ({reason})"
            expect(action in REASON_ACTIONS[reason], f"{where}: action {action}")
            if v["row"] == ROW_NONE:
                expect(v["column"] == COL_NONE and v["outbound"] == 0, f"{where}: row and column")
                expect(reason in ("unprotected", "spoofed"), f"{where}: reason without a row")
                if reason == "unprotected":
                    expect(v["service"] == 0, f"{where}: service of an unprotected header")
            else:
                expect(v["row"] == header_row(desc.flags, v["outbound"]), f"{where}: row {v['row']}")
                expect(v["column"] <= 4, f"{where}: column {v['column']}")
            options = (v["mss"], v["wscale"], v["sack"])
            if action in (ACT_PASS, ACT_DROP):
                expect(v["value"] == 0 and options == (0, 0, 0), f"{where}: fields of PASS or DROP")
            elif action in (ACT_ESTABLISH, ACT_FORWARD, ACT_RESET):
                expect(options == (0, 0, 0), f"{where}: option fields")
            elif action == ACT_SYNACK:
                byte = option_byte(mss_table_at(item), desc)
                expect((v["value"] >> 23) & 0xFF == byte, f"{where}: option byte of the cookie")
                expect(v["value"] >> 31 == item.slot & 1, f"{where}: slot parity")
                if check_mac:
                    mac = syn_sip.mac(b.key, inbound_tuple(desc), desc.seq, byte, item.slot)
                    expect(v["value"] & 0x7FFFFF == mac & 0x7FFFFF, f"{where}: cookie MAC")
                if v["service"] in advertise:
                    expect(options == (*advertise[v["service"]], int(desc.sack_ok)), f"{where}: SYN-ACK options")
            elif action == ACT_OPEN:
                cookie = (desc.ack - 1) & M32
                expect(v["value"] == cookie, f"{where}: OPEN value")
                expect(options == (mss_table_at(item)[(cookie >> 28) & 7], (cookie >> 24) & 0xF, (cookie >> 23) & 1),
                       f"{where}: OPEN options {options}")
    b.check(check)


def expect_reason_list(b, expected):
    """Reasons of the headers in acceptance order. None takes any reason."""
    def check(result):
        seen = reasons_of(result)
        expect(len(seen) == len(expected), f"{len(seen)} verdicts, expected {len(expected)}")
        for index, (got, want) in enumerate(zip(seen, expected)):
            expect(want is None or got == want, f"header {index}: {got}, expected {want}")
    b.check(check)


class Script:
    """Scripted headers a few cycles apart, each with the reason that the state table gives it."""

    def __init__(self, b, at, gap=3):
        self.b = b
        self.at = at
        self.gap = gap
        self.expected = []

    def send(self, packet, reason=None, inside=False, gap=None, port=None, junk=0, desc=None):
        cycle = self.at
        if desc is not None:
            self.b.stim.h(cycle, desc)
        elif port is not None or junk:
            packet.ingress_port = port if port is not None else (SERVER_PORT if inside else CLIENT_PORT)
            self.b.stim.h(cycle, packet.desc(junk))
        else:
            self.b.raw(cycle, packet, inside)
        self.expected.append(reason)
        self.at += self.gap if gap is None else gap
        return cycle

    def sw(self, op, conn, value=0, learned=False, ipv4=True, tup=None):
        """A software op after the headers sent so far, with its results read before the next one."""
        command = sw_op(self.b, op, tup or raw_tuple(conn), self.at, value=value, learned=learned, ipv4=ipv4)
        op_results(self.b, command + 26)
        self.at = command + 32
        return command

    def close(self):
        expect_reason_list(self.b, self.expected)


def op_fields(result):
    out = []
    for _, _, _, word, _ in results_of(result, "OP_STATUS"):
        out.append({"result": (word >> 4) & 7, "valid": (word >> 26) & 1, "learned": (word >> 27) & 1,
                    "phase": (word >> 28) & 3, "fin_in": (word >> 30) & 1, "fin_out": word >> 31})
    return out


def read_values(result, reg):
    return [value for _, _, _, value, _ in results_of(result, reg)]


def cookie_of(b, conn, isn, slot=0, mss=1460, wscale=7, sack=True):
    options = mss_index(b.mss_table, mss or 0, mss is not None) << 5 | (15 if wscale is None else min(wscale, 14)) << 1
    if conn.ipv4:
        tup = (ipv4_mapped(conn.client_addr), ipv4_mapped(conn.server_addr), conn.client_port, conn.server_port)
    else:
        tup = (conn.client_addr, conn.server_addr, conn.client_port, conn.server_port)
    return make_cookie(b.key, tup, isn, options | int(sack), slot)


def handshake(b, conn, isn=None):
    isn = b.rng.getrandbits(32) if isn is None else isn
    return isn, cookie_of(b, conn, isn), b.rng.getrandbits(32)


# state table

@generator
def rst_on_opening(b):
    """An inbound RST with a flow's exact tuple releases its OPENING entry. The client's retransmitted
    ACK or its first segment still carries a valid cookie and opens the flow again, before or after the
    server's SYN-ACK has passed untracked."""
    start = b.setup()
    s = Script(b, start)

    first = b.connection("before_synack", start)
    isn, cookie, server_isn = handshake(b, first)
    s.send(b.packet(first, SYN, isn, mss=1460, wscale=7, sack_ok=True), "cookie sent")
    s.send(b.packet(first, ACK, isn + 1, cookie + 1), "cookie valid")
    s.send(b.packet(first, RST, b.rng.getrandbits(32)), "client reset")
    s.send(b.packet(first, ACK, isn + 1, cookie + 1), "cookie valid")
    synack_at = s.send(b.packet(first, SYN | ACK, server_isn, isn + 1, inbound=False), "established", inside=True)
    s.send(b.packet(first, ACK | PSH, isn + 1, cookie + 1), "tracked")

    second = b.connection("after_synack", start)
    isn2, cookie2, server_isn2 = handshake(b, second)
    s.send(b.packet(second, SYN, isn2, mss=1460, wscale=7, sack_ok=True), "cookie sent")
    s.send(b.packet(second, ACK, isn2 + 1, cookie2 + 1), "cookie valid")
    s.send(b.packet(second, RST | ACK, isn2 + 1, cookie2 + 1), "client reset")
    s.send(b.packet(second, SYN | ACK, server_isn2, isn2 + 1, inbound=False), "untracked", inside=True)
    s.send(b.packet(second, ACK | PSH, isn2 + 1, cookie2 + 1), "cookie valid")
    s.send(b.packet(second, SYN | ACK, server_isn2, isn2 + 1, inbound=False), "established", inside=True)
    s.send(b.packet(second, ACK | PSH, server_isn2 + 1, isn2 + 1, inbound=False), "tracked", inside=True)

    # a second RST finds no entry, also in the next cycle and in the cycle right after the insert
    third = b.connection("twice", start)
    isn3, cookie3, _ = handshake(b, third)
    s.send(b.packet(third, ACK, isn3 + 1, cookie3 + 1), "cookie valid", gap=1)
    s.send(b.packet(third, RST, isn3 + 1), "client reset", gap=1)
    s.send(b.packet(third, RST, isn3 + 1), "no flow")

    # the server's own RST on OPENING answers the client with the stored cookie plus one
    fourth = b.connection("server_rst", start)
    isn4, cookie4, _ = handshake(b, fourth)
    s.send(b.packet(fourth, ACK, isn4 + 1, cookie4 + 1), "cookie valid")
    s.send(b.packet(fourth, RST, 0, isn4 + 1, inbound=False), "server reset", inside=True)
    s.send(b.packet(fourth, ACK, isn4 + 1, cookie4 + 1), "cookie valid")

    # an OPENING entry of a service moved to bypass mode is still released by the client's RST
    fifth = b.connection("bypass", start)
    isn5, cookie5, _ = handshake(b, fifth)
    s.send(b.packet(fifth, ACK, isn5 + 1, cookie5 + 1), "cookie valid")
    b.write("SVC_CTRL0", service_words(mode=MODE_BYPASS)[0], s.at)
    s.at = b.commit(s.at) + 30
    s.send(b.packet(fifth, RST, isn5 + 1), "client reset")
    s.send(b.packet(fifth, RST, isn5 + 1), "untracked")
    s.send(b.packet(fifth, ACK, isn5 + 1, cookie5 + 1), "untracked")
    b.reads(["CNT_DROP_CLIENT_RESET", "CNT_RELEASE3", "CNT_RELEASE4", "CNT_DROP_NO_FLOW", "OCCUPANCY"], s.at + 40)
    s.close()
    expect_contract(b)

    def check(result):
        kinds = [(r["kind"], r["cause"]) for r in records(result)]
        insert, client, server = (REC_INSERT, 0), (REC_RELEASE, 3), (REC_RELEASE, 4)
        wanted = [insert, client, insert, insert, client, insert, insert, client, insert, server, insert, insert,
                  client]
        expect(kinds == wanted, f"records {kinds}")
        by_cycle = {item.cycle: v for _, item, v in verdicts(result)}
        expect(by_cycle[synack_at]["value"] == (server_isn - cookie) & M32, "offset after the reopen")
        reset = [v for _, _, v in verdicts(result) if v["action"] == ACT_RESET]
        expect([v["value"] for v in reset] == [(cookie4 + 1) & M32], "RESET value")
        counts = [read_values(result, name) for name in ("CNT_DROP_CLIENT_RESET", "CNT_RELEASE3", "CNT_RELEASE4",
                                                         "CNT_DROP_NO_FLOW", "OCCUPANCY")]
        expect(counts == [[4], [4], [1], [1], [3]], f"counters {counts}")
    b.check(check)


@generator
def state_table_edges(b, gap=3, tail=0):
    """Flag combinations at the edges of every row, FIN flags through a CLOSING entry reached by an RST,
    and the OPENING column of services moved to bypass and to learn mode. A tail of random headers
    follows with every flag byte, ingress ports at the class edges and short timeouts."""
    services = [{}, {"mode": MODE_LEARN, "port_lo": 81, "port_hi": 81}, {"port_lo": 82, "port_hi": 82}]
    start = b.setup(services=services)
    s = Script(b, start, gap)

    # no live entry, protect
    none = b.connection("none", start)
    s.send(b.packet(none, SYN | FIN, 1, mss=1460), "cookie sent")
    s.send(b.packet(none, SYN | ACK, 1, 2), "invalid")
    s.send(b.packet(none, SYN | RST, 1), "no flow")
    s.send(b.packet(none, 0, 1), "invalid")
    s.send(b.packet(none, FIN, 1), "invalid")
    s.send(b.packet(none, PSH | URG, 1), "invalid")
    s.send(b.packet(none, ACK | RST, 1, 2), "no flow")
    s.send(b.packet(none, ACK | FIN, 1, 2), "bad cookie")
    s.send(b.packet(none, SYN, 1, inbound=False), "untracked", inside=True)
    s.send(b.packet(none, SYN | ACK | RST, 1, 2, inbound=False), "untracked", inside=True)
    s.send(b.packet(none, ACK, 1, 2, inbound=False), "untracked", inside=True)

    # no live entry, learn: only an ACK-bearing outbound header learns, and FIN on it sets no flag
    learned = b.connection("learned", start)
    learned.server_port = 81
    s.send(b.packet(learned, SYN, 1, inbound=False), "untracked", inside=True)
    s.send(b.packet(learned, 0, 1, inbound=False), "untracked", inside=True)
    s.send(b.packet(learned, FIN, 1, inbound=False), "untracked", inside=True)
    s.send(b.packet(learned, SYN | ACK | FIN, 1, 2, inbound=False), "untracked", inside=True)
    s.send(b.packet(learned, ACK | FIN, 1, 2, inbound=False), "learned", inside=True)
    s.sw(3, learned)
    s.send(b.packet(learned, SYN | FIN, 2), "SYN on tracked")
    s.send(b.packet(learned, SYN | FIN, 1, inbound=False), "tracked", inside=True)
    s.sw(3, learned)
    s.send(b.packet(learned, ACK | FIN, 2, 2), "tracked")
    s.sw(3, learned)

    # OPEN: FIN without ACK and SYN-ACK inbound are the other row, an outbound SYN with FIN sets its flag
    flow = b.connection("flow", start)
    isn, cookie, server_isn = handshake(b, flow)
    s.send(b.packet(flow, ACK | FIN, isn + 1, cookie + 1), "cookie valid")
    s.send(b.packet(flow, SYN | ACK, server_isn, isn + 1, inbound=False), "established", inside=True)
    s.send(b.packet(flow, FIN, isn + 1), "tracked")
    s.send(b.packet(flow, SYN | ACK, isn + 1, cookie + 1), "tracked")
    s.send(b.packet(flow, SYN, server_isn + 1, inbound=False), "tracked", inside=True)
    s.sw(3, flow)
    s.send(b.packet(flow, ACK | FIN, isn + 1, cookie + 1), "tracked")
    s.send(b.packet(flow, RST, isn + 2), "tracked")
    s.sw(3, flow)
    s.send(b.packet(flow, RST, isn + 2), "tracked")
    s.send(b.packet(flow, RST, server_isn + 1, inbound=False), "tracked", inside=True)
    s.send(b.packet(flow, SYN, isn, mss=1460), "SYN on closing")
    s.sw(3, flow)
    s.send(b.packet(flow, ACK | FIN, server_isn + 1, isn + 2, inbound=False), "tracked", inside=True)
    s.sw(3, flow)
    s.send(b.packet(flow, ACK | PSH, isn + 2, cookie + 9), "tracked")
    s.send(b.packet(flow, SYN | ACK, server_isn, isn + 1, inbound=False), "tracked", inside=True)
    s.sw(3, flow)

    # CLOSING reached by the server's RST: its SYN-ACK is handled as on OPEN and returns the entry
    other = b.connection("server_rst", start)
    isn2, cookie2, server_isn2 = handshake(b, other)
    s.send(b.packet(other, ACK, isn2 + 1, cookie2 + 1), "cookie valid")
    s.send(b.packet(other, SYN | ACK, server_isn2, isn2 + 1, inbound=False), "established", inside=True)
    s.send(b.packet(other, RST, server_isn2 + 1, inbound=False), "tracked", inside=True)
    s.send(b.packet(other, SYN | ACK, server_isn2, isn2 + 1, inbound=False), "establish again", inside=True)
    s.sw(3, other)

    # OPENING entries of two services, then one moves to bypass and the other to learn
    opening = {}
    for port in (80, 82):
        for name in ("syn", "valid", "failing", "other", "rst", "synack", "server_rst", "outbound"):
            conn = b.connection(f"{name}_{port}", start)
            conn.server_port = port
            isn_o, cookie_o, server_o = handshake(b, conn)
            s.send(b.packet(conn, ACK, isn_o + 1, cookie_o + 1), "cookie valid", gap=1)
            opening[name, port] = (conn, isn_o, cookie_o, server_o)
    b.write("SVC_CTRL0", service_words(mode=MODE_BYPASS)[0], s.at)
    b.write("SVC_CTRL2", service_words(mode=MODE_LEARN)[0], s.at)
    s.at = b.commit(s.at) + 30
    for port in (80, 82):
        for name, (conn, isn_o, cookie_o, server_o) in ((n, opening[n, port]) for n in
                                                       ("syn", "valid", "failing", "other", "rst", "synack",
                                                        "server_rst", "outbound")):
            if name == "syn":
                s.send(b.packet(conn, SYN, isn_o, mss=1460), "untracked")
            elif name == "valid":
                s.send(b.packet(conn, ACK, isn_o + 1, cookie_o + 1), "opening")
            elif name == "failing":
                s.send(b.packet(conn, ACK, isn_o + 1, cookie_o + 7), "opening")
            elif name == "other":
                s.send(b.packet(conn, FIN, isn_o + 1), "opening")
            elif name == "rst":
                s.send(b.packet(conn, RST, isn_o + 1), "client reset")
            elif name == "synack":
                s.send(b.packet(conn, SYN | ACK, server_o, isn_o + 1, inbound=False), "established", inside=True)
                s.send(b.packet(conn, ACK | PSH, isn_o + 1, cookie_o + 1), "tracked")
            elif name == "server_rst":
                s.send(b.packet(conn, RST, 0, isn_o + 1, inbound=False), "server reset", inside=True)
            else:
                s.send(b.packet(conn, ACK, server_o + 1, isn_o + 1, inbound=False), "opening", inside=True)
    b.reads(["CNT_DROP_OPENING", "CNT_COOKIES_FAILED", "CNT_COOKIES_VALID", "OCCUPANCY"], s.at + 40)
    tail_start = s.at
    if tail:
        random_tail(b, s, tail, [value for key, value in opening.items() if key[1] == 80] + [
            (learned, 1, 2, 1), (flow, isn, cookie, server_isn), (other, isn2, cookie2, server_isn2)])
    s.close()
    expect_contract(b, advertise={0: (1460, 7), 2: (1460, 7)})

    def check(result):
        phases = [(op["learned"], op["phase"], op["fin_in"], op["fin_out"]) for op in op_fields(result)]
        wanted = [(1, 1, 0, 0), (1, 1, 0, 1), (1, 2, 1, 1), (0, 1, 0, 0), (0, 2, 1, 0), (0, 2, 1, 0),
                  (0, 2, 1, 1), (0, 2, 1, 1), (0, 1, 0, 0)]
        expect(phases[:len(wanted)] == wanted, f"entries read {phases}")
        failed = [v for _, item, v in verdicts(result) if REASONS[v["reason"]] == "opening"
                  and item.info.row == 1 and item.info.mode == MODE_PROTECT and item.cycle < tail_start]
        expect(not failed, "an opening verdict in protect mode among the moved services")
        inserts = records(result, REC_INSERT)
        expect(all((r["state"] >> 3) & 3 == 0 for r in inserts), "an insert record with a FIN flag")
    b.check(check)


def random_tail(b, s, count, flows):
    """Random headers of the given flows: any flag byte, sequence and acknowledgement numbers near the
    flow's own, ingress ports on both sides of the class edges, junk in the ignored bits and random
    options, with short timeouts and scan ops."""
    rng = b.rng
    for name, value in (("HANDSHAKE_MS", 40), ("IDLE_MS", 60), ("CLOSE_MS", 30), ("SCAN_INTERVAL", 4)):
        b.write(name, value, s.at)
    b.write("SVC_CTRL0", service_words()[0], s.at)
    s.at = b.commit(s.at) + 30
    inside_ports = (0, 4, 15)
    outside_ports = (16, 255, 256, 300, 0xFFFF)
    for index in range(count):
        conn, isn, cookie, server_isn = rng.choice(flows)
        outbound = rng.random() < 0.4
        flags = rng.getrandbits(8)
        if outbound:
            seq, ack = server_isn + rng.choice([0, 1, rng.randrange(5000)]), isn + 1
        else:
            seq, ack = isn + rng.choice([0, 1]), cookie + rng.choice([1, 1, 2, rng.randrange(5000)])
        packet = b.packet(conn, flags, seq, ack, inbound=not outbound, mss=rng.choice([None, 536, 1460, 0xFFFF]),
                          wscale=rng.choice([None, 0, 14, 15]), sack_ok=rng.random() < 0.5)
        port = rng.choice(inside_ports if outbound else outside_ports)
        if rng.random() < 0.05:
            port = rng.choice(outside_ports if outbound else inside_ports)
        s.send(packet, None, port=port, junk=rng.getrandbits(128), gap=1 if rng.random() < 0.85 else 2)
        if index % 400 == 399:
            s.sw(3, conn)


@generator
def expiry_edges(b):
    """Entries at the last live millisecond and at their expiry: OPENING, OPEN and CLOSING, and the
    refresh threshold on both sides."""
    start = b.setup(HANDSHAKE_MS=40, IDLE_MS=60, CLOSE_MS=30, SCAN_INTERVAL=2048)
    s = Script(b, start)

    # OPENING: the same cookie one millisecond before the expiry opens again without a write, and at the
    # expiry it inserts again through the flow's own expired way
    flow = b.connection("opening", start)
    isn, cookie, server_isn = handshake(b, flow)
    insert = s.send(b.packet(flow, ACK, isn + 1, cookie + 1), "cookie valid")
    s.at = insert + 39
    s.send(b.packet(flow, ACK, isn + 1, cookie + 1), "open again", gap=1)
    s.send(b.packet(flow, ACK, isn + 1, cookie + 1), "cookie valid")

    # OPEN: a header one millisecond before the expiry refreshes, one at the expiry finds no entry
    idle = b.connection("idle", start)
    isn2, cookie2, server_isn2 = handshake(b, idle)
    s.send(b.packet(idle, ACK, isn2 + 1, cookie2 + 1), "cookie valid")
    established = s.send(b.packet(idle, SYN | ACK, server_isn2, isn2 + 1, inbound=False), "established", inside=True)
    s.at = established + 59
    refreshed = s.send(b.packet(idle, ACK | PSH, isn2 + 1, cookie2 + 40), "tracked")
    s.at = refreshed + 60
    s.send(b.packet(idle, ACK | PSH, server_isn2 + 1, isn2 + 1, inbound=False), "untracked", inside=True, gap=1)
    s.send(b.packet(idle, ACK | PSH, isn2 + 1, cookie2 + 40), "bad cookie")

    # refresh threshold of a 60 ms timeout: 53 ms left writes nothing, 52 ms left refreshes
    expiries = []
    for left in (53, 52):
        conn = b.connection(f"left{left}", start)
        isn3, cookie3, server_isn3 = handshake(b, conn)
        s.send(b.packet(conn, ACK, isn3 + 1, cookie3 + 1), "cookie valid")
        at = s.send(b.packet(conn, SYN | ACK, server_isn3, isn3 + 1, inbound=False), "established", inside=True)
        s.at = at + 60 - left
        s.send(b.packet(conn, ACK | PSH, isn3 + 1, cookie3 + 1), "tracked")
        s.sw(3, conn)
        expiries.append((at, at + 60 - left))

    # CLOSING: a header one millisecond before the close expiry refreshes it, and at the expiry the
    # handshake ACK again reuses the flow's own expired way
    closing = b.connection("closing", start)
    isn4, cookie4, server_isn4 = handshake(b, closing)
    s.send(b.packet(closing, ACK, isn4 + 1, cookie4 + 1), "cookie valid")
    s.send(b.packet(closing, SYN | ACK, server_isn4, isn4 + 1, inbound=False), "established", inside=True)
    s.send(b.packet(closing, ACK | FIN, isn4 + 1, cookie4 + 1), "tracked")
    closed = s.send(b.packet(closing, ACK | FIN, server_isn4 + 1, isn4 + 2, inbound=False), "tracked",
                    inside=True)
    s.at = closed + 29
    refreshed = s.send(b.packet(closing, ACK, isn4 + 2, cookie4 + 2), "tracked")
    s.at = refreshed + 30
    s.send(b.packet(closing, ACK, isn4 + 1, cookie4 + 1), "cookie valid")
    b.reads(["OCCUPANCY", "CNT_RELEASE5", "CNT_RELEASE6"], s.at + 40)
    s.close()
    expect_contract(b)

    def check(result):
        causes = [r["cause"] for r in records(result, REC_RELEASE)]
        expect(causes == [5, 5], f"release causes {causes}")
        ms_of = {item.cycle: item.ms for item in result.items}
        found = read_values(result, "OP_RES_EXPIRY")
        for (at, header), expiry in zip(expiries, found):
            expect(ms_of[header] - ms_of[at] == header - at, "the bus does not tick once a cycle")
        expect(found[0] == (ms_of[expiries[0][0]] + 60) & M32, f"53 ms left was refreshed: {found[0]}")
        expect(found[1] == (ms_of[expiries[1][1]] + 60) & M32, f"52 ms left was not refreshed: {found[1]}")
    b.check(check)


@generator
def opening_slots(b):
    """SR-07 edges on an OPENING entry: a cookie of the previous slot opens again, an equal cookie keeps
    the expiry, a different one replaces the value and the expiry, and a failing one is counted as a
    failed cookie check."""
    start = b.setup(SLOT_SEC=1, HANDSHAKE_MS=20_000)
    first = b.probe(start + 8100).trace["slot"][0]
    b.note(f"the first slot advance is at the end of cycle {first}")
    s = Script(b, first - 200)

    flow = b.connection("retry", start)
    isn, cookie, server_isn = handshake(b, flow)
    s.send(b.packet(flow, SYN, isn, mss=1460, wscale=7, sack_ok=True), "cookie sent")
    s.send(b.packet(flow, ACK, isn + 1, cookie + 1), "cookie valid")
    s.sw(3, flow)
    s.at = first + 100
    s.send(b.packet(flow, ACK, isn + 1, cookie + 1), "open again")
    s.sw(3, flow)
    s.send(b.packet(flow, SYN, isn, mss=536), "SYN on opening")
    second = b.cookie(flow, isn, 1, 536, None, False)
    s.send(b.packet(flow, ACK, isn + 1, second + 1), "open again")
    s.sw(3, flow)
    s.send(b.packet(flow, ACK, isn + 1, second + 5), "opening")
    s.send(b.packet(flow, ACK, isn + 1, cookie + 1), "open again")
    s.send(b.packet(flow, SYN | ACK, server_isn, isn + 1, inbound=False), "established", inside=True)
    b.reads(["CNT_COOKIES_VALID", "CNT_COOKIES_FAILED", "CNT_DROP_OPENING", "CNT_OPENED"], s.at + 40)
    s.close()
    expect_contract(b)

    # a slot length committed in the cycle of the next advance applies from the advance after it
    b.write("SLOT_SEC", 3, first + 997)
    commit = b.commit(first + 999)
    for offset in (2, 1002, 1998, 2002, 4002):
        b.read("SLOT_NOW", commit + offset)

    def check(result):
        counts = [read_values(result, name) for name in ("CNT_COOKIES_VALID", "CNT_COOKIES_FAILED",
                                                         "CNT_DROP_OPENING", "CNT_OPENED")]
        expect(counts == [[4], [1], [1], [4]], f"counters {counts}")
        values = read_values(result, "OP_RES_VALUE")
        expiries = read_values(result, "OP_RES_EXPIRY")
        expect(values == [cookie, cookie, second], f"stored cookies {values}")
        expect(expiries[0] == expiries[1] and expiries[2] != expiries[1], f"expiries {expiries}")
        last = [v for _, _, v in verdicts(result)][-1]
        expect(last["value"] == (server_isn - cookie) & M32, "the offset is not taken against the stored cookie")
        slots = result.trace["slot"]
        expect(result.trace["commit"][-1] == slots[1], "the commit did not apply in the cycle of the advance")
        expect(slots[2] - slots[1] == 1000 and slots[3] - slots[2] == 3000, f"slot advances {slots}")
    b.check(check)


# register map and key

RESET_VALUES = {"ID": 0x53594E10, "STICKY": 0, "CTRL": 0, "HANDSHAKE_MS": 5000, "IDLE_MS": 300000,
                "CLOSE_MS": 10000, "GRACE_MS": 10000, "SLOT_SEC": 8, "SCAN_INTERVAL": 64, "OP_PORTS": 0,
                "OP_VALUE": 0, "OP_CMD": 0, "OP_STATUS": 0, "OP_RES_VALUE": 0, "OP_RES_EXPIRY": 0,
                "OCCUPANCY": 0, "SLOT_NOW": 0}


def reset_value(name):
    if name in RESET_VALUES:
        return RESET_VALUES[name]
    if name.startswith("MSS_TABLE"):
        return MSS_TABLE_RESET[int(name[9:])]
    if name.startswith("SVC_ADVERTISE"):
        return 0x5B4
    if name.startswith(("KEY", "PORT_CLASS", "SVC_", "OP_", "CNT_")) and name != "CNT_SCAN_WAIT":
        return 0
    return None


UNMAPPED = [0x028, 0x02C, 0x080, 0x0FC, 0x10C, 0x12C, 0x1EC, 0x22C, 0x2EC, 0x32C, 0x33C, 0x3FC, 0x438, 0x43C,
            0x464, 0x47C, 0x49C, 0x4A0, 0xFFC]


@generator
def regmap_edges(b):
    """Every register at its reset value, every range limit on both sides, unmapped gaps, partial
    strobes, write-only and read-only addresses, and a read in the cycle of a write to the same
    register."""
    b.time(0, TIME_BASE_NS, 1_000_000)
    names = [name for name in REG if name not in ("STATUS", "MS_NOW")]
    at = b.prof.init_done_cycle + 10
    b.reads(names, at)
    for address in UNMAPPED:
        b.read(address, at)

    # writes with the response each must get
    plan = []
    limits = [("HANDSHAKE_MS", 1, 0), ("HANDSHAKE_MS", (1 << 31) - 1, 1 << 31), ("IDLE_MS", 1, 0),
              ("CLOSE_MS", (1 << 31) - 1, M32), ("CLOSE_MS", 1, 0), ("GRACE_MS", 0, 1 << 31),
              ("SLOT_SEC", 1, 0), ("SLOT_SEC", 64, 65), ("SCAN_INTERVAL", 4, 3), ("SCAN_INTERVAL", 2048, 2049),
              ("SVC_CTRL3", 1 | 2 << 1 | 1 << 3 | 32 << 8, 1 | 2 << 1 | 1 << 3 | 33 << 8),
              ("SVC_CTRL4", 1 | 1 << 1 | 128 << 8, 1 | 1 << 1 | 129 << 8),
              ("SVC_CTRL5", 0, 3 << 1), ("SVC_CTRL6", 2 << 1 | 0xFFFF_00F0, 1 | 1 << 3 | 128 << 8),
              ("SVC_ADVERTISE7", 14 << 16 | 0xFFFF, 15 << 16), ("OP_CMD", None, 0), ("OP_CMD", None, 4),
              ("OP_CMD", None, 6), ("OP_CMD", None, 7)]
    for name, good, bad in limits:
        if good is not None:
            plan.append((name, good, 0xF, 0))
        plan.append((name, bad, 0xF, 2))
    for strb in (0x0, 0x1, 0x7, 0x8, 0xE):
        plan.append(("IDLE_MS", 4321, strb, 2))
    for name in ("ID", "STATUS", "OP_STATUS", "OP_RES_VALUE", "OP_RES_EXPIRY", "OCCUPANCY", "MS_NOW", "SLOT_NOW",
                 "CNT_HEADERS", "CNT_SCAN_WAIT", "CNT_RELEASE8", "CNT_DROP_CLIENT_RESET"):
        plan.append((name, 0, 0xF, 2))
    for address in UNMAPPED:
        plan.append((address, 0xFFFF_FFFF, 0xF, 2))
    plan += [("MSS_TABLE0", 0xFFFF_0001, 0xF, 0), ("PORT_CLASS7", 0x8000_0001, 0xF, 0),
             ("SVC_PORTS9", 0x0000_FFFF, 0xF, 0), ("SVC_ADVERTISE9", 0xFFF0_05DC, 0xF, 0),
             ("SVC_PREFIX3_15", 0xFFFF_FFFF, 0xF, 0), ("KEY3", 0xFFFF_FFFF, 0xF, 0), ("STICKY", 0xFFFF_FFFF, 0xF, 0)]
    at = b.rnext + 10
    for name, data, strb, _ in plan:
        b.write(name, data, at, strb)
    check_at = b.wnext + 4
    b.reads([name for name, *_ in plan if isinstance(name, str) and name not in ("STATUS", "MS_NOW")], check_at)

    # a read in the cycle of a write to the same register returns the old value
    same = max(b.wnext, b.rnext) + 4
    b.write("CLOSE_MS", 777, same)
    b.read("CLOSE_MS", same)
    b.read("CLOSE_MS", same + 2)
    b.write("OP_VALUE", 0x1234, same + 4)
    b.read("OP_VALUE", same + 4)
    b.read("OP_VALUE", same + 6)

    def check(result):
        responses = [entry[2] for entry in result.axi if entry[0] == "B"]
        wanted = [resp for *_, resp in plan] + [0, 0]
        expect(responses == wanted, f"write responses {responses}")
        reads = [entry for entry in result.axi if entry[0] == "R"]
        first = reads[:len(names)]
        for (_, _, resp, value, address), name in zip(first, names):
            want = reset_value(name)
            expect(resp == 0, f"{name} read refused")
            expect(want is None or value == want, f"{name} reads {value:#x} after reset, expected {want}")
        for _, _, resp, value, _ in reads[len(names):len(names) + len(UNMAPPED)]:
            expect(resp == 2 and value == 0, "an unmapped read was not refused with zero data")
        tail = [(resp, value) for _, _, resp, value, _ in reads[-4:]]
        expect(tail == [(0, 1), (0, 777), (0, 0), (0, 0x1234)], f"read beside a write {tail}")
    b.check(check)


@generator
def key_commit_edges(b):
    """Key commits refused for a service in learn mode and for a valid but expired entry, accepted with a
    disabled service in protect mode and together with a configuration commit, and the stated key change
    procedure while flows send."""
    services = [{"mode": MODE_LEARN}, {"enable": False, "port_lo": 81, "port_hi": 81}]
    start = b.setup(services=services, IDLE_MS=30, SCAN_INTERVAL=2048)
    keys = [b.rng.getrandbits(128) for _ in range(3)]

    at = b.set_key(keys[0], start)
    b.reads(["STICKY"], at + 2)
    b.write("SVC_CTRL0", service_words(mode=MODE_BYPASS)[0], at + 4)
    at = b.commit(at + 4)
    at = b.set_key(keys[1], at + 40)
    b.reads(["STICKY"], at + 2)

    # a software entry that expires stays valid until a scan op or a clear removes it
    ghost = b.connection("ghost", start)
    command = sw_op(b, 1, raw_tuple(ghost), at + 10, value=5)
    op_results(b, command + 26)
    b.write("STICKY", 4, command + 60)
    at = b.set_key(keys[2], command + 100)
    b.reads(["STICKY", "OCCUPANCY"], at + 2)
    b.write("SCAN_INTERVAL", 4, at + 10)
    b.commit(at + 10)
    at = b.write("CTRL", 4, at + 20)
    b.reads(["OCCUPANCY", "CNT_RELEASE0", "CNT_RELEASE8", "STATUS"], at + 2200)

    # the key together with a configuration commit in one write
    at = b.write("STICKY", 4, at + 2300)
    for word in range(4):
        b.write(f"KEY{word}", (keys[0] >> (32 * word)) & M32, at + 2)
    b.write("SVC_CTRL1", service_words(enable=False, port_lo=81, port_hi=81)[0], at + 10)
    at = b.write("CTRL", 3, at + 12)
    b.reads(["STICKY", "STATUS"], at + 2)

    # the procedure: bypass, clear, wait for an empty table, new key, modes back, while flows send
    b.key = keys[0]
    b.write("SVC_CTRL0", service_words()[0], at + 40)
    at = b.commit(at + 40) + 40
    flows = []
    for index in range(4):
        conn = b.connection(f"f{index}", start)
        isn, cookie, _ = handshake(b, conn)
        b.raw(at + 2 * index, b.packet(conn, ACK, isn + 1, cookie + 1))
        flows.append((conn, isn))
    for step in range(1, 40):
        conn, isn = flows[step % 4]
        b.raw(at + 10 + 4 * step, b.packet(conn, ACK | PSH, isn + 1, 5))
    b.write("SVC_CTRL0", service_words(mode=MODE_BYPASS)[0], at + 20)
    at = b.commit(at + 20)
    at = b.write("CTRL", 4, at + 30)
    b.reads(["OCCUPANCY"], at + 4)
    b.reads(["OCCUPANCY"], at + 150)
    new_key = b.rng.getrandbits(128)
    at = b.set_key(new_key, at + 200)
    b.reads(["STICKY"], at + 2)
    b.write("SVC_CTRL0", service_words()[0], at + 4)
    at = b.commit(at + 4) + 40
    b.key = new_key
    for index, (conn, isn) in enumerate(flows):
        b.raw(at + index, b.packet(conn, ACK | PSH, isn + 1, 5))
    fresh = b.connection("fresh", start)
    isn, cookie, _ = handshake(b, fresh)
    b.raw(at + 10, b.packet(fresh, SYN, isn, mss=1460, wscale=7, sack_ok=True))
    b.raw(at + 11, b.packet(fresh, ACK, isn + 1, cookie + 1))
    expect_contract(b, check_mac=False)

    def check(result):
        decisions = [ok for _, ok in result.trace["key"]]
        expect(decisions == [True, False, True, False, True, True], f"key commits {decisions}")
        occupancy = read_values(result, "OCCUPANCY")
        expect(occupancy[0] == 1 and occupancy[1] == 0 and occupancy[-1] == 0, f"occupancy reads {occupancy}")
        tail = reasons_of(result)[-6:]
        expect(tail == ["bad cookie"] * 4 + ["cookie sent", "cookie valid"], f"after the key change {tail}")
    b.check(check)


# software ops

@generator
def sw_ops_phases(b):
    """Read, insert over and delete of an entry in each phase, not found for absent and expired flows,
    and a learned insert over a proxied entry."""
    services = [{}, {"mode": MODE_LEARN, "port_lo": 81, "port_hi": 81}]
    start = b.setup(services=services, HANDSHAKE_MS=400, SCAN_INTERVAL=2048)
    s = Script(b, start)
    expected = []

    def make(name, phase):
        conn = b.connection(name, start)
        isn, cookie, server_isn = handshake(b, conn)
        if phase == "passthru":
            conn.server_port = 81
            s.send(b.packet(conn, ACK, 1, 2, inbound=False), "learned", inside=True)
            return conn
        s.send(b.packet(conn, ACK, isn + 1, cookie + 1), "cookie valid")
        if phase == "opening":
            return conn
        s.send(b.packet(conn, SYN | ACK, server_isn, isn + 1, inbound=False), "established", inside=True)
        if phase == "closing":
            s.send(b.packet(conn, ACK | FIN, isn + 1, cookie + 1), "tracked")
            s.send(b.packet(conn, ACK | FIN, server_isn + 1, isn + 2, inbound=False), "tracked", inside=True)
        elif phase == "rst":
            s.send(b.packet(conn, ACK | FIN, isn + 1, cookie + 1), "tracked")
            s.send(b.packet(conn, RST, isn + 2), "tracked")
        return conn

    phases = {"opening": 0, "open": 1, "closing": 2, "rst": 2, "passthru": 1}
    for phase in phases:
        conn = make(f"read_{phase}", phase)
        s.sw(3, conn)
        expected.append((0, phase))
        s.sw(1, conn, value=0xABCD_0000 | len(expected))
        expected.append((2, "open"))
        s.sw(3, conn)
        expected.append((0, "open"))
    for phase in phases:
        conn = make(f"delete_{phase}", phase)
        s.sw(2, conn)
        expected.append((0, phase))
        s.sw(3, conn)
        expected.append((1, None))
        s.sw(2, conn)
        expected.append((1, None))

    # a learned insert over a proxied entry, and the next header of the flow
    conn = make("relearned", "open")
    s.sw(1, conn, learned=True)
    expected.append((2, "passthru"))
    s.send(b.packet(conn, ACK | PSH, 5, 6), "tracked")
    s.sw(3, conn)
    expected.append((0, "passthru"))

    # an IPv4 op ignores the upper words of the address registers
    conn = make("upper", "open")
    junk = 0xABCD << 96 | 0x1234 << 64 | 0x5555 << 32
    s.sw(3, conn, tup=(conn.client_addr | junk, conn.server_addr | junk, conn.client_port, conn.server_port))
    expected.append((0, "open"))

    # an expired entry is not found by a read or a delete
    b.write("IDLE_MS", 20, s.at)
    s.at = b.commit(s.at) + 30
    conn = b.connection("expired", start)
    s.sw(1, conn, value=99)
    expected.append((0, "open"))
    s.at += 30
    s.sw(3, conn)
    expected.append((1, None))
    s.sw(2, conn)
    expected.append((1, None))

    # while an op runs, OP_STATUS shows busy with the fields of the op before it
    conn = make("busy", "closing")
    s.sw(3, conn)
    expected.append((0, "closing"))
    command = sw_op(b, 2, raw_tuple(b.connection("absent", start)), s.at)
    busy_read = b.read("OP_STATUS", command + 1)
    expected.append((0, "closing"))
    op_results(b, command + 26)
    expected.append((1, None))
    s.at = command + 32
    b.reads(["OCCUPANCY", "CNT_RELEASE7", "CNT_REFUSED"], s.at + 10)
    s.close()
    expect_contract(b)

    shapes = {"opening": (0, 0, 0, 0), "open": (0, 1, 0, 0), "closing": (0, 2, 1, 1), "rst": (0, 2, 1, 0),
              "passthru": (1, 1, 0, 0)}

    def check(result):
        ops = op_fields(result)
        expect(len(ops) == len(expected), f"{len(ops)} op results, expected {len(expected)}")
        for index, (op, (code, phase)) in enumerate(zip(ops, expected)):
            expect(op["result"] == code, f"op {index}: result {op['result']}, expected {code}")
            shape = (op["learned"], op["phase"], op["fin_in"], op["fin_out"])
            if phase is None:
                expect(op["valid"] == 0 and shape == (0, 0, 0, 0), f"op {index}: fields of not found")
            else:
                expect(op["valid"] == 1 and shape == shapes[phase], f"op {index}: entry {shape}, expected {phase}")
        causes = [r["cause"] for r in records(result, REC_RELEASE)]
        expect(causes == [7] * len(phases), f"release causes {causes}")
        words = [word for _, cycle, _, word, _ in results_of(result, "OP_STATUS") if cycle == busy_read + 1]
        expect(words and words[0] & 3 == 1, f"OP_STATUS while busy {words}")
    b.check(check)


@generator
def refusals(b):
    """Refused inserts with all candidate sets full: cookies in every cycle across millisecond ticks,
    learning and software inserts, one overflow record per millisecond between them, and the values and
    family bits of the records."""
    services = [{}, {"mode": MODE_LEARN, "port_lo": 81, "port_hi": 81},
                {"ipv4": False, "prefix": V6_NET, "prefix_len": 32, "port_lo": 443, "port_hi": 443}]
    start = b.setup(services=services, inc=100_000, SCAN_INTERVAL=2048)
    at = start
    for index in range(b.prof.entries):
        conn = b.connection(f"fill{index}", start)
        isn, cookie, _ = handshake(b, conn)
        b.raw(at, b.packet(conn, ACK, isn + 1, cookie + 1))
        at += 1
    at += 30

    # cookies every cycle for three milliseconds
    burst = at
    for index in range(30):
        conn = b.connection(f"burst{index}", start)
        isn, cookie, _ = handshake(b, conn)
        b.raw(at, b.packet(conn, ACK, isn + 1, cookie + 1))
        at += 1
    v6 = Connection("v6", 0x2A00_1450 << 96 | 77, V6_NET | 5, 50000, 443, ipv4=False)
    isn, cookie, _ = handshake(b, v6)
    b.raw(at + 40, b.packet(v6, ACK, isn + 1, cookie + 1))

    # a refused header and a refused software insert in one millisecond, then software alone
    learner = b.connection("learner", start)
    learner.server_port = 81
    command = sw_op(b, 1, raw_tuple(b.connection("soft", start)), at + 60, value=0x7777_0001)
    b.raw(command - 2, b.packet(learner, ACK, 1, 2, inbound=False), inside=True)
    op_results(b, command + 26)
    command = sw_op(b, 1, raw_tuple(b.connection("soft2", start)), command + 60, value=0x7777_0002)
    op_results(b, command + 26)
    command = sw_op(b, 1, raw_tuple(b.connection("soft3", start)), command + 60, learned=True, value=0x7777_0003)
    op_results(b, command + 26)
    b.reads(["CNT_REFUSED", "CNT_DROP_TABLE_FULL", "CNT_COOKIES_VALID", "OCCUPANCY"], command + 40)
    expect_contract(b, advertise={})

    def check(result):
        overflows = records(result, REC_OVERFLOW)
        refused = [item for item in result.items if item.outcome is not None and item.outcome.refused]
        ms_values = sorted({item.ms for item in refused})
        expect([r["ms"] for r in overflows] == ms_values, f"overflow ms {[r['ms'] for r in overflows]}")
        burst_ms = {item.ms for item in refused if burst <= item.cycle < burst + 30}
        expect(len(burst_ms) >= 3, f"the burst spans {len(burst_ms)} milliseconds")
        expect(len(refused) == 30 + 1 + 1 + 3, f"{len(refused)} refusals")
        last = overflows[-2:]
        expect([r["value"] for r in last] == [0x7777_0002, 0], f"values of software overflows {last}")
        expect(all((r["state"] >> 6) & 1 == 1 for r in overflows if r["server_port"] == 80), "IPv4 bit")
        v6_records = [r for r in overflows if r["server_port"] == 443]
        expect(len(v6_records) == 1 and v6_records[0]["state"] == 0, "the IPv6 overflow record")
        results = [op["result"] for op in op_fields(result)]
        expect(results == [3, 3, 3], f"op results {results}")
        counts = [read_values(result, name) for name in ("CNT_REFUSED", "CNT_DROP_TABLE_FULL", "CNT_COOKIES_VALID",
                                                         "OCCUPANCY")]
        expect(counts == [[35], [31], [39], [8]], f"counters {counts}")
    b.check(check)


@generator
def clear_in_traffic(b, flows=8, cycles=900):
    """A clear pass while headers of several flows take most cycles: entries visited by the pass are
    released with cause clear, flows inserted behind the pass keep their entries, and the flows whose
    entries went see the no-entry column."""
    services = [{}, {"mode": MODE_LEARN, "port_lo": 81, "port_hi": 81}]
    start = b.setup(services=services, SCAN_INTERVAL=4)
    table = []
    for index in range(flows):
        conn = b.connection(f"f{index}", start)
        conn.server_port = 80 if index % 3 else 81
        table.append((conn,) + handshake(b, conn))
    rng = b.rng
    request = None
    for at in range(start, start + cycles):
        if at == start + cycles // 3:
            request = b.write("CTRL", 4, at)
            for offset in range(0, 60, 2):
                b.read("STATUS", at + offset)
        if rng.random() < 0.2:
            continue
        conn, isn, cookie, server_isn = rng.choice(table)
        kind = rng.randrange(6)
        if conn.server_port == 81:
            b.raw(at, b.packet(conn, ACK | PSH, server_isn + 1, isn + 1, inbound=False), inside=True)
        elif kind < 2:
            b.raw(at, b.packet(conn, ACK, isn + 1, cookie + 1))
        elif kind == 2:
            b.raw(at, b.packet(conn, SYN | ACK, server_isn, isn + 1, inbound=False), inside=True)
        elif kind == 3:
            b.raw(at, b.packet(conn, RST, isn + 1))
        else:
            b.raw(at, b.packet(conn, ACK | PSH, isn + 1, cookie + 1 + rng.randrange(100)))
    b.reads(["OCCUPANCY", "CNT_RELEASE8", "STATUS", "CNT_SCAN_WAIT"], start + cycles + 40)
    expect_contract(b, advertise={})

    def check(result):
        clears = [cycle for cycle, _, clear in result.trace["scan"] if clear]
        expect(len(clears) == b.prof.scan_ops, f"{len(clears)} scan ops in clear passes")
        expect(clears[0] > request, "the clear pass began before its request")
        released = [r for r in records(result, REC_RELEASE) if r["cause"] == 8]
        expect(released, "the clear released nothing")
        expect(read_values(result, "OCCUPANCY")[-1] > 0, "the flows inserted behind the pass were lost")
    b.check(check)


@generator
def event_loss_edges(b):
    """The event FIFO with the collector stalled: exactly full loses nothing, the next record is lost, a
    record in the one cycle with ready high is lost because the leaving one makes no room, an item's
    second record is lost when one entry is free, and a sticky clear in the cycle of a loss keeps the
    flag. Records lost at the FIFO still count in the counters of their kind, and a software op waits
    for room."""
    start = b.setup(services=[{}, {"mode": MODE_LEARN, "port_lo": 81, "port_hi": 81}], HANDSHAKE_MS=30,
                    SCAN_INTERVAL=2048)
    b.ready(start, event=0)
    at = start + 5
    inserts = []

    def ack(cycle, conn=None):
        conn = conn or b.connection("ack", start)
        isn, cookie, _ = handshake(b, conn)
        b.raw(cycle, b.packet(conn, ACK, isn + 1, cookie + 1))
        inserts.append(cycle)
        return conn, isn, cookie

    reuse, reuse_isn, reuse_cookie = ack(at)
    for index in range(1, 64):
        ack(at + index)
    b.reads(["CNT_EVT_LOSS", "STICKY"], at + 63 + 30)
    lost_first = at + 100
    ack(lost_first)
    b.reads(["CNT_EVT_LOSS", "STICKY"], lost_first + 30)

    # one cycle of ready while a record enters
    lone = lost_first + 100
    ack(lone)
    b.ready(lone + 21, event=1)
    b.ready(lone + 22, event=0)

    # a sticky clear in the cycle in which a record is lost, then one in a quiet cycle
    ack(lone + 50)
    clear_at = lone + 100
    ack(clear_at)
    b.write("STICKY", 1, clear_at + 21)
    b.reads(["STICKY", "CNT_EVT_LOSS"], clear_at + 30)
    b.write("STICKY", 1, clear_at + 40)
    b.reads(["STICKY", "CNT_EVT_LOSS"], clear_at + 50)

    # after the handshake timeout the first flow's ACK releases its expired way and inserts again, with
    # one entry free for the two records
    split = clear_at + 100
    b.ready(split + 20, event=1)
    b.ready(split + 21, event=0)
    b.raw(split, b.packet(reuse, ACK, reuse_isn + 1, reuse_cookie + 1))
    b.reads(["CNT_EVT_LOSS", "STICKY", "CNT_RELEASE5"], split + 30)

    # a learned insert lost whole, and a software op held back by the room rule
    learner = b.connection("learner", start)
    learner.server_port = 81
    learned_at = split + 50
    b.raw(learned_at, b.packet(learner, ACK, 1, 2, inbound=False), inside=True)
    command = sw_op(b, 3, raw_tuple(learner), split + 60)
    b.reads(["OP_STATUS", "CNT_LEARNED", "CNT_EVT_LOSS"], command + 40)
    b.ready(split + 200, event=1)
    b.reads(["CNT_EVT_LOSS", "STICKY", "CNT_SCAN_WAIT", "CNT_LEARNED", "OP_STATUS"], split + 300)
    expect_contract(b)

    def check(result):
        lost = [(cycle, (value & 0xF, (value >> 4) & 0xF)) for cycle, value in result.lost]
        wanted = [(lost_first + 21, (REC_INSERT, 0)), (lone + 21, (REC_INSERT, 0)), (clear_at + 21, (REC_INSERT, 0)),
                  (split + 21, (REC_INSERT, 0)), (learned_at + 21, (REC_INSERT, 1))]
        expect(lost == wanted, f"lost records {lost}")
        sticky = read_values(result, "STICKY")
        expect(sticky[:2] == [0, 1] and sticky[2] & 1 and not sticky[3] & 1, f"sticky reads {sticky}")
        expect(reasons_of(result)[-2:] == ["cookie valid", "learned"], "the reusing ACK and the learning header")
        expect(result.trace["sw"][-1] > split + 200, "the software op did not wait for room")
        expect(read_values(result, "CNT_LEARNED") == [1, 1], "a lost learned insert is not counted")
    b.check(check)


# classification

@generator
def port_classes(b):
    """Ingress classes at the ends of the class bits, spoofed sources of services in every mode, and the
    service match at the limits of prefixes, port ranges, families and service order."""
    v6_exact = V6_NET | 0x1234
    services = [
        {},
        {"mode": MODE_BYPASS, "prefix": 0x0A02_0000, "port_lo": 22, "port_hi": 22},
        {"mode": MODE_LEARN, "ipv4": False, "prefix": V6_NET, "prefix_len": 32, "port_lo": 443, "port_hi": 443},
        {"prefix": 0x0A01_0500, "prefix_len": 24},
        {"enable": False, "prefix": 0x0A03_0000, "port_lo": 25, "port_hi": 25},
        {"prefix": 0, "prefix_len": 0, "port_lo": 9, "port_hi": 9, "mss": 9000, "wscale": 0},
        {"prefix": 0x0A04_0001, "prefix_len": 32, "port_lo": 1000, "port_hi": 1002},
        {"prefix": 0x0A05_0000, "port_lo": 5000, "port_hi": 4000},
        {"ipv4": False, "prefix": v6_exact, "prefix_len": 128, "port_lo": 80, "port_hi": 80},
        {"ipv4": False, "prefix": 0, "prefix_len": 0, "port_lo": 7, "port_hi": 7, "mss": 0xFFFF, "wscale": 14},
        {"prefix": 0xDEAD_BEEF << 32 | 0x0A06_FFFF, "port_lo": 0, "port_hi": 0xFFFF},
        {"ipv4": False, "prefix": V6_NET | 0x7FFF << 64, "prefix_len": 33, "port_lo": 443, "port_hi": 443},
        None, None, None,
        {"prefix": 0x0A08_0000, "port_lo": 8080, "port_hi": 8080, "mss": 1200, "wscale": 3},
    ]
    start = b.setup(services=services, inside=0xFFFE, PORT_CLASS1=1, PORT_CLASS7=1 << 31)
    s = Script(b, start)

    def spoof(src, src_port, port, reason, service=0, dst=0xC633_6401, ipv4=True, flags=SYN, **fields):
        packet = Packet(src, dst, src_port, 40000, flags, b.rng.getrandbits(32), 0, ipv4=ipv4, **fields)
        s.send(packet, (reason, service), port=port)

    server = SERVER_NET | 1
    spoof(server, 80, 0, "spoofed")
    spoof(server, 80, 1, "untracked")
    spoof(server, 80, 32, "untracked")
    spoof(server, 80, 33, "spoofed")
    spoof(server, 80, 254, "spoofed")
    spoof(server, 80, 255, "untracked")
    spoof(server, 80, 256, "spoofed")
    spoof(server, 80, 0xFFFF, "spoofed")
    spoof(0x0A02_0001, 22, 300, "spoofed", 1)
    spoof(V6_NET | 9, 443, 300, "spoofed", 2, ipv4=False)
    spoof(0x0A01_0505, 80, 300, "spoofed", 0)
    spoof(0x0A03_0001, 25, 300, "unprotected")
    spoof(server, 80, 300, "unprotected", protocol=17)
    spoof(server, 80, 300, "unprotected", tcp_present=False)
    spoof(server, 80, 300, "unprotected", ipv4=False)

    def inbound(dst, dst_port, reason, service=0, ipv4=True, src=0xC633_6402, src_port=41000, port=300, junk=0):
        packet = Packet(src, dst, src_port, dst_port, SYN, b.rng.getrandbits(32), 0, ipv4=ipv4, mss=1460)
        s.send(packet, (reason, service), port=port, junk=junk)

    inbound(server, 80, "cookie sent", 0, src=0xC633_6401, src_port=40000)

    # a header whose source and destination both match is inbound
    inbound(server, 80, "cookie sent", 0, src=0x0A02_0001, src_port=22)
    inbound(0x0A01_0505, 80, "cookie sent", 0)
    inbound(0x0A09_0909, 9, "cookie sent", 5)
    inbound(0x0A04_0001, 999, "unprotected")
    inbound(0x0A04_0001, 1000, "cookie sent", 6)
    inbound(0x0A04_0001, 1002, "cookie sent", 6)
    inbound(0x0A04_0001, 1003, "unprotected")
    inbound(0x0A04_0002, 1000, "unprotected")
    inbound(0x0A05_0001, 4500, "unprotected")
    inbound(0x0A05_0001, 5000, "unprotected")
    inbound(v6_exact, 80, "cookie sent", 8, ipv4=False, src=0x2A00 << 112 | 1)
    inbound(v6_exact + 1, 80, "unprotected", ipv4=False, src=0x2A00 << 112 | 1)
    inbound(v6_exact ^ 1 << 127, 7, "cookie sent", 9, ipv4=False, src=0x2A00 << 112 | 2)
    inbound(SERVER_NET | 1, 80, "unprotected", ipv4=False, src=0x2A00 << 112 | 3)
    inbound(V6_NET | 1, 443, "untracked", 2, ipv4=False, src=0x2A00 << 112 | 4)
    inbound(server, 80, "cookie sent", 0, junk=b.rng.getrandbits(128))
    inbound(server, 80, "unprotected", port=1)
    inbound(0x0A09_0909, 9, "unprotected", port=255)
    inbound(0x0A06_0001, 0, "cookie sent", 10)
    inbound(0x0A06_FFFF, 0xFFFF, "cookie sent", 10)
    inbound(0x0A07_0001, 0, "unprotected")
    inbound(V6_NET | 1 << 94 | 5, 8443, "unprotected", ipv4=False, src=0x2A00 << 112 | 5)
    inbound(V6_NET | 0x7FFF << 64, 443, "untracked", 2, ipv4=False, src=0x2A00 << 112 | 6)
    spoof(V6_NET | 1 << 94 | 5, 443, 300, "spoofed", 2, ipv4=False)
    inbound(0x0A08_0001, 8080, "cookie sent", 15)
    spoof(0x0A08_0001, 8080, 300, "spoofed", 15)

    # port 1 moves outside with a commit, so its outbound header becomes spoofed
    b.write("PORT_CLASS0", 0xFFFC, s.at)
    s.at = b.commit(s.at) + 30
    spoof(server, 80, 1, "spoofed")
    spoof(server, 80, 2, "untracked")

    expected = s.expected
    b.reads(["CNT_DROP_SPOOFED", "CNT_HEADERS"], s.at + 40)
    expect_contract(b, advertise={0: (1460, 7), 5: (9000, 0), 6: (1460, 7), 8: (1460, 7), 9: (0xFFFF, 14),
                                  10: (1460, 7), 15: (1200, 3)})

    def check(result):
        seen = [(REASONS[v["reason"]], v["service"]) for _, _, v in verdicts(result)]
        expect(len(seen) == len(expected), f"{len(seen)} verdicts")
        for index, (got, want) in enumerate(zip(seen, expected)):
            expect(got == want, f"header {index}: {got}, expected {want}")
    b.check(check)


MSS_TABLE_EDGES = [536, 1220, 1460, 1300, 1400, 9000, 1440, 0xFFFF]


@generator
def option_edges(b):
    """A non-ascending MSS table, MSS values at and around its entries, window scales up to the clamp,
    options on an ACK that must be ignored, and an MSS table commit between a SYN and its ACK."""
    shadow = {f"MSS_TABLE{index}": value for index, value in enumerate(MSS_TABLE_EDGES)}
    start = b.setup(**shadow)
    s = Script(b, start)
    cases = [(0, 0, True), (535, 13, False), (1220, 14, True), (1299, 15, False), (1300, None, True),
             (1439, 1, False), (1440, 2, True), (1460, 3, False), (9000, 4, True), (0xFFFE, 5, False),
             (0xFFFF, 6, True), (1400, 7, False), (None, 14, True), (None, None, False)]
    commit_flow = None
    for index, (mss, wscale, sack) in enumerate(cases):
        conn = b.connection(f"o{index}", start)
        isn = b.rng.getrandbits(32)
        s.send(b.packet(conn, SYN, isn, mss=mss, wscale=wscale, sack_ok=sack), "cookie sent")
        cookie = b.cookie(conn, isn, 0, mss, wscale, sack)
        if index == len(cases) - 1:
            commit_flow = (conn, isn, cookie)
            continue
        desc = make_desc(conn.client_addr, conn.server_addr, True, conn.client_port, 80, ACK, isn + 1, cookie + 1,
                         CLIENT_PORT, mss=1220, wscale=9, sack_ok=not sack)
        s.send(None, "cookie valid", desc=desc)

    # the OPEN of the last flow takes its MSS from the table committed after its SYN
    conn, isn, cookie = commit_flow
    b.write("MSS_TABLE0", 1111, s.at)
    commit = b.commit(s.at)
    s.at = commit + 30
    s.send(b.packet(conn, ACK, isn + 1, cookie + 1), "cookie valid")
    s.close()

    def table_at(item):
        return MSS_TABLE_EDGES if item.cycle <= commit + 2 else [1111] + MSS_TABLE_EDGES[1:]
    expect_contract(b, mss_table_at=table_at)

    def check(result):
        opens = [v for _, _, v in verdicts(result) if v["action"] == ACT_OPEN]
        expect(opens[-1]["mss"] == 1111, f"MSS after the commit {opens[-1]['mss']}")
        indexes = [(v["value"] >> 28) & 7 for _, _, v in verdicts(result) if v["action"] == ACT_SYNACK]
        expect(indexes == [0, 0, 1, 1, 3, 4, 6, 6, 6, 6, 7, 4, 0, 0], f"MSS indexes {indexes}")
    b.check(check)


@generator
def mapped_tuples(b):
    """IPv4 headers and IPv6 headers with the IPv4-mapped addresses of the same hosts are one flow, and a
    full IPv6 flow next to an IPv4 flow with the same low address bits stays apart."""
    mapped_net = 0xFFFF << 32 | SERVER_NET
    services = [{}, {"ipv4": False, "prefix": mapped_net, "prefix_len": 112},
                {"ipv4": False, "prefix": V6_NET, "prefix_len": 32, "port_lo": 443, "port_hi": 443}]
    start = b.setup(services=services)
    s = Script(b, start)

    v4 = b.connection("v4", start)
    v6 = Connection("v6", ipv4_mapped(v4.client_addr), ipv4_mapped(v4.server_addr), v4.client_port, 80, ipv4=False)
    isn, cookie, server_isn = handshake(b, v4)
    s.send(b.packet(v4, SYN, isn, mss=1460, wscale=7, sack_ok=True), "cookie sent")
    s.send(b.packet(v6, SYN, isn, mss=1460, wscale=7, sack_ok=True), "cookie sent")
    s.send(b.packet(v6, ACK, isn + 1, cookie + 1), "cookie valid")
    s.send(b.packet(v4, ACK, isn + 1, cookie + 1), "open again")
    s.send(b.packet(v6, SYN | ACK, server_isn, isn + 1, inbound=False), "established", inside=True)
    s.send(b.packet(v4, ACK | PSH, isn + 1, cookie + 1), "tracked")
    s.send(b.packet(v4, ACK | PSH, server_isn + 1, isn + 1, inbound=False), "tracked", inside=True)
    s.sw(3, v4)
    s.sw(3, v6, ipv4=False)

    wide = Connection("wide", 0x2A00_1450_0000_0000_0000_0000 << 32 | v4.client_addr, V6_NET | 0x1_0000_0001,
                      v4.client_port, 443, ipv4=False)
    isn2, cookie2, server_isn2 = handshake(b, wide)
    s.send(b.packet(wide, SYN, isn2, mss=1460, wscale=7, sack_ok=True), "cookie sent")
    s.send(b.packet(wide, ACK, isn2 + 1, cookie2 + 1), "cookie valid")
    s.send(b.packet(wide, SYN | ACK, server_isn2, isn2 + 1, inbound=False), "established", inside=True)
    s.sw(3, wide, ipv4=False)
    s.sw(3, wide, tup=(wide.client_addr & M32, wide.server_addr & M32, wide.client_port, 443))
    s.sw(2, v6, ipv4=False)
    s.send(b.packet(v4, ACK | PSH, isn + 1, cookie + 50), "bad cookie")
    s.send(b.packet(wide, ACK | PSH, isn2 + 1, cookie2 + 1), "tracked")
    s.close()
    expect_contract(b, advertise={0: (1460, 7), 1: (1460, 7), 2: (1460, 7)})

    def check(result):
        synacks = [v["value"] for _, _, v in verdicts(result) if v["action"] == ACT_SYNACK]
        expect(synacks[0] == synacks[1] == cookie, "the two families give different cookies")
        results = [op["result"] for op in op_fields(result)]
        expect(results == [0, 0, 0, 1, 0], f"op results {results}")
        inserts = records(result, REC_INSERT)
        expect(inserts[0]["client_addr"] == ipv4_mapped(v4.client_addr), "tuple of the first insert")
        expect(inserts[1]["client_addr"] == wide.client_addr and inserts[1]["server_addr"] == wide.server_addr,
               "tuple of the IPv6 insert")
    b.check(check)


# reset and grace

@generator
def reset_edges(b):
    """Resets in mid-traffic with a software op busy, a commit pending, a clear requested, the grace
    period running, verdict ready low and the collector stalled, each followed by register, op and
    header accesses in the first cycle after it, and a reset during initialization."""
    start = b.setup(services=[{"mode": MODE_BYPASS}], grace_ms=5000, SCAN_INTERVAL=4, IDLE_MS=777)
    b.write("SVC_CTRL0", service_words()[0], start)
    b.commit(start)
    at = start + 30
    for index in range(40):
        conn = b.connection(f"a{index}", start)
        isn, cookie, _ = handshake(b, conn)
        b.raw(at + index, b.packet(conn, ACK, isn + 1, cookie + 1))
    b.ready(at + 20, verdict=0, event=0)
    b.write("CTRL", 4, at + 10)
    command = sw_op(b, 3, raw_tuple(b.connection("busy", start)), at + 12)
    b.write("HANDSHAKE_MS", 9, command + 2)
    b.commit(command + 4)
    reset_at = command + 5
    b.stim.rst(reset_at, 1)

    # first cycle after the reset: a read, an op command and a header
    first = reset_at + 1
    b.ready(first, verdict=1, event=1)
    b.wnext = b.rnext = first
    b.read("STATUS", first)
    b.write("OP_CMD", 3, first)
    probe = b.connection("probe", start)
    b.raw(first, b.packet(probe, SYN, 1, mss=1460))
    b.reads(["STATUS", "OP_STATUS", "STICKY", "HANDSHAKE_MS", "IDLE_MS", "SLOT_NOW", "OCCUPANCY", "CNT_HEADERS",
             "CNT_EVT_LOSS", "CNT_COOKIES_VALID"], first + 2)

    # the key is zero again, so a cookie made with key zero is valid
    b.key = 0
    b.write("PORT_CLASS0", 0xFFFF, first + 2)
    b.service(0, first + 2)
    b.write("GRACE_MS", 0, first + 2)
    configured = b.commit(first + 2)
    early = b.connection("early", start)
    isn, cookie, _ = handshake(b, early)
    early_at = max(configured, first + b.prof.init_done_cycle) + 10
    b.raw(early_at, b.packet(early, ACK, isn + 1, cookie + 1))

    # a reset, and a second one while the sweep after it runs
    second = max(b.rnext, early_at) + 100
    b.stim.rst(second, 3)
    third = second + 3 + b.prof.init_done_cycle // 2
    b.stim.rst(third, 2)
    again = third + 2
    b.wnext = b.rnext = again
    b.read("STATUS", again)
    b.write("GRACE_MS", 0, again)
    b.raw(again, b.packet(probe, SYN, 1, mss=1460))
    b.write("PORT_CLASS0", 0xFFFF, again)
    b.service(0, again)
    configured = b.commit(again)
    late = b.connection("late", start)
    isn2, cookie2, _ = handshake(b, late)
    b.raw(max(configured, again + b.prof.init_done_cycle) + 10, b.packet(late, ACK, isn2 + 1, cookie2 + 1))
    b.reads(["STATUS", "OCCUPANCY", "CNT_HEADERS", "CNT_OPENED"], again + b.prof.init_done_cycle + 60)
    expect_contract(b, check_mac=False)

    def check(result):
        expect(len(result.trace["reset"]) == 3, f"resets {result.trace['reset']}")
        seen = reasons_of(result)
        expect(seen[-3] == seen[-1] == "cookie valid", f"after the resets {seen[-4:]}")
        after = [cycle for cycle in result.accepts if cycle > third]
        expect(after and after[0] >= again + b.prof.init_done_cycle, "a header was taken before the sweep ended")
        expect(read_values(result, "HANDSHAKE_MS") == [5000], "HANDSHAKE_MS after the reset")
        expect(result.trace["sw"][-1] >= first + b.prof.init_done_cycle, "the op ran before the sweep ended")
    b.check(check)


@generator
def grace_commits(b, grace_ms=150):
    """Which commits start or restart the grace period: into protect mode, a port range or prefix length
    change of a protect service and enabling a disabled protect service do, an advertised option, a learn
    service, the grace time alone and a zero grace time do not. The last three rows are the model's
    reading of a changed prefix and of a disabled service put into protect mode."""
    services = [{"mode": MODE_BYPASS}, {"mode": MODE_LEARN, "port_lo": 81, "port_hi": 81},
                {"enable": False, "port_lo": 82, "port_hi": 82}]
    start = b.setup(services=services, grace_ms=0)
    plan = [
        (0, [("SVC_CTRL0", service_words()[0])], True),
        (80, [("GRACE_MS", grace_ms)], False),
        (160, [("SVC_PORTS0", 81 << 16 | 80)], True),
        (200, [("SVC_ADVERTISE0", 9 << 16 | 1400)], False),
        (240, [("SVC_PORTS1", 82 << 16 | 81), ("SVC_PREFIX0_1", SERVER_NET | 0x100)], False),
        (280, [("SVC_CTRL2", service_words(port_lo=82, port_hi=82)[0])], True),
        (480, [("SVC_CTRL0", service_words(prefix_len=17)[0])], True),
        (560, [("SVC_CTRL0", service_words(mode=MODE_BYPASS, prefix_len=17)[0])], False),
        (640, [("SVC_CTRL0", service_words(prefix_len=17)[0])], True),
        (820, [("SVC_PREFIX1_0", 0x1234)], True),
        (1000, [("SVC_CTRL3", service_words(enable=False, port_lo=83, port_hi=83)[0])], True),
        (1180, [("SVC_PREFIX0_0", SERVER_NET | 0x77)], True),
    ]
    commits = []
    for offset, writes, starts in plan:
        for reg, value in writes:
            b.write(reg, value, start + offset)
        commits.append(b.commit(start + offset))
    span = 1300
    for index in range(span):
        conn = Connection("ack", b.rng.getrandbits(32), SERVER_NET | b.rng.randrange(2, 256),
                          b.rng.randrange(1024, 65536), 80)
        b.raw(start + index, b.packet(conn, ACK, 5, b.rng.getrandbits(32)))
    for offset in range(0, span, 8):
        b.read("STATUS", start + offset)
    expect_contract(b, advertise={})

    def check(result):
        applied = [cycle for cycle in result.trace["commit"] if cycle >= start]
        expect(len(applied) == len(plan), f"{len(applied)} commits applied")
        wanted = [cycle for cycle, (_, _, starts) in zip(applied, plan) if starts]
        started = [cycle for cycle in result.trace["grace"] if cycle >= start]
        expect(started == wanted, f"grace starts {started}, expected {wanted}")
        passes = [item.cycle for item in result.items if item.kind == "hdr"
                  and REASONS[item.outcome.reason] == "grace pass"]
        expect(not [p for p in passes if p <= applied[2]], "a grace pass with a grace time of zero")
        expect(any(applied[2] + grace_ms + 5 < p < applied[6] for p in passes), "the restart did not extend")
        expect(not [p for p in passes if applied[5] + grace_ms + 2 < p <= applied[6]], "the grace period ran on")
    b.check(check)


@generator
def sw_op_distances(b, distances=(1, 2, 3, 4, 5, 6, 20, 21, 22)):
    """A software rewrite of a live flow followed by a header of that flow at each short distance, and a
    header that moves a flow to CLOSING followed by a software read at each distance. The op is pending
    from the cycle after its command and takes the first cycle without a header."""
    start = b.setup()
    s = Script(b, start)
    flows = {}
    for distance in distances:
        for kind in ("rewrite", "read"):
            conn = b.connection(f"{kind}{distance}", start)
            isn, cookie, server_isn = handshake(b, conn)
            s.send(b.packet(conn, ACK, isn + 1, cookie + 1), "cookie valid", gap=1)
            s.send(b.packet(conn, SYN | ACK, server_isn, isn + 1, inbound=False), "established", inside=True, gap=1)
            flows[kind, distance] = (conn, isn, cookie, server_isn)
    at = s.at + 30
    offsets = []
    for distance in distances:
        conn, isn, cookie, _ = flows["rewrite", distance]
        offset = b.rng.getrandbits(32)
        command = sw_op(b, 1, raw_tuple(conn), at, value=offset)
        b.raw(command + 1 + distance, b.packet(conn, ACK | PSH, isn + 1, cookie + 1))
        offsets.append(offset)
        conn, isn, cookie, _ = flows["read", distance]
        command = sw_op(b, 3, raw_tuple(conn), command + distance + 30)
        b.raw(command + 1 - distance, b.packet(conn, RST, isn + 1))
        op_results(b, command + 26)
        at = command + 40

    # a learned insert ignores the offset register
    conn, isn, cookie, _ = flows["rewrite", distances[0]]
    command = sw_op(b, 1, raw_tuple(conn), at, value=0x5555_AAAA, learned=True)
    b.raw(command + 2, b.packet(conn, ACK | PSH, isn + 1, cookie + 1))
    command = sw_op(b, 3, raw_tuple(conn), command + 30)
    op_results(b, command + 26)
    expect_contract(b)

    def check(result):
        forwarded = [v["value"] for _, item, v in verdicts(result) if v["action"] == ACT_FORWARD
                     and item.cycle > s.at and v["row"] == 1]
        expect(forwarded == offsets, f"offsets after the rewrites {forwarded}")
        phases = [op["phase"] for op in op_fields(result)]
        expect(phases == [2] * len(distances) + [1], f"phases read {phases}")
        expect(read_values(result, "OP_RES_VALUE")[-1] == 0, "a learned insert kept the offset")
        expect(reasons_of(result)[-1] == "tracked" and verdicts(result)[-1][2]["action"] == ACT_PASS,
               "the header after the learned insert")
    b.check(check)


@generator
def ctrl_while_pending(b):
    """CTRL writes while a configuration commit waits for the other bank: a second commit and a commit
    with a clear are refused whole, a clear alone and a key commit are taken, and a sticky clear in the
    cycle of a time step keeps the flag."""
    start = b.setup(SCAN_INTERVAL=4)
    for index in range(200):
        conn = Connection("syn", b.rng.getrandbits(32), SERVER_NET | 2, b.rng.randrange(1024, 65536), 80)
        b.raw(start + index, b.packet(conn, SYN, b.rng.getrandbits(32), mss=1460))
    at = start + 40
    b.write("SVC_ADVERTISE0", 7 << 16 | 1000, at)
    first = b.commit(at)
    b.write("SVC_ADVERTISE0", 7 << 16 | 1001, first)
    plan = [(1, 0), (1, 2), (5, 2), (4, 0), (2, 0)]
    for data, _ in plan:
        b.write("CTRL", data, first)
    for offset in range(0, 40, 2):
        b.read("STATUS", first + offset)

    step = first + 60
    b.time(step, TIME_BASE_NS + step * 1_000_000 + 5_000_000, 1_000_000)
    b.write("STICKY", 2, step)
    b.reads(["STICKY", "CNT_TIME_STEP"], step + 3)
    b.write("STICKY", 2, step + 10)
    b.reads(["STICKY", "CNT_TIME_STEP"], step + 13)
    expect_contract(b, advertise={})

    def check(result):
        responses = [entry[2] for entry in result.axi if entry[0] == "B"]
        wanted = [resp for _, resp in plan]
        expect(responses[-(len(plan) + 2):-2] == wanted, f"CTRL responses {responses[-(len(plan) + 2):]}")
        expect(len(result.trace["clear"]) == 1, f"clear requests {result.trace['clear']}")
        expect([ok for _, ok in result.trace["key"]][-1] is False, "a key commit with a commit pending")
        sticky = read_values(result, "STICKY")
        expect(sticky[-2] & 2 and not sticky[-1] & 2, f"sticky reads {sticky}")
    b.check(check)


@generator
def first_millisecond(b):
    """Refusals in millisecond 0 after reset, with a slow bus: the first overflow record is written even
    though no earlier millisecond has had one, and the refusals behind it in that millisecond write
    none."""
    start = b.setup(services=[{}, {"mode": MODE_LEARN, "port_lo": 81, "port_hi": 81}], inc=2_000,
                    SCAN_INTERVAL=2048)
    at = start
    for index in range(b.prof.entries + 3):
        conn = b.connection(f"f{index}", start)
        isn, cookie, _ = handshake(b, conn)
        b.raw(at, b.packet(conn, ACK, isn + 1, cookie + 1))
        at += 1
    learner = b.connection("learner", start)
    learner.server_port = 81
    b.raw(at + 2, b.packet(learner, ACK, 1, 2, inbound=False), inside=True)
    command = sw_op(b, 1, raw_tuple(b.connection("soft", start)), at + 4, value=3)
    op_results(b, command + 26)
    b.reads(["MS_NOW", "CNT_REFUSED", "CNT_DROP_TABLE_FULL"], command + 40)
    expect_contract(b)

    def check(result):
        refused = [item for item in result.items if item.outcome is not None and item.outcome.refused]
        expect(len(refused) == 5 and {item.ms for item in refused} == {0}, "refusals in millisecond 0")
        overflows = records(result, REC_OVERFLOW)
        expect(len(overflows) == 1 and overflows[0]["ms"] == 0, f"overflow records {overflows}")
    b.check(check)
