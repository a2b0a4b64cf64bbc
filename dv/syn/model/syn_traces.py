import random

from syn_params import FIN, SYN, ACK, MODE_BYPASS, ipv4_mapped
from syn_scenarios import SERVER_NET, generator, service_words
from syn_tcp import Connection, Packet

TRACE_HEADERS = 200_000
CLIENT_NET = 0xC633_0000
NET_MASK = 0xFFFF_0000
FILL_FLOWS = 11_469


def random_source(rng):
    while True:
        addr = rng.getrandbits(32)
        if addr & NET_MASK not in (SERVER_NET, CLIENT_NET):
            return addr


def tuple_of(conn):
    return ipv4_mapped(conn.client_addr), conn.client_port, ipv4_mapped(conn.server_addr), conn.server_port


def flood_packets(rng, syns, acks, extra):
    kinds = [SYN] * syns + [ACK] * acks
    rng.shuffle(kinds)
    return [flood_packet(rng, kind) for kind in kinds + [SYN] * extra]


def flood_packet(rng, kind):
    server = SERVER_NET | rng.randrange(1, 0x10000)
    source = random_source(rng)
    port = rng.randrange(1024, 65536)
    if kind == SYN:
        return Packet(source, server, port, 80, SYN, rng.getrandbits(32), 0, mss=rng.choice([None, 536, 1460, 8960]),
                      wscale=rng.choice([None, 0, 7, 14]), sack_ok=rng.random() < 0.5)
    return Packet(source, server, port, 80, ACK, rng.getrandbits(32), rng.getrandbits(32))


@generator
def flood_target(b, headers=TRACE_HEADERS, syns=152_000, acks=31_000, connections=1000, established=8,
                 established_segments=100, switch_after=1500, grace_ms=2000, spread=160_000):
    start = b.setup(services=[{"mode": MODE_BYPASS}], grace_ms=grace_ms, SLOT_SEC=1)
    net = b.network()

    # the flood stops where the trace reaches its length
    flood_rng = random.Random(b.rng.getrandbits(64))
    net.fill(start, flood_packets(flood_rng, syns, acks, headers - syns - acks))
    net.when(lambda: len(net.sent) >= headers, lambda model, cycle: net.filler.clear())
    used = set()

    def new_connection(name, at, **options):
        while True:
            conn = b.connection(name, at, server=b.rng.randrange(1, 200), **options)
            key = (conn.client_addr, conn.client_port, conn.server_addr)
            if key not in used:
                used.add(key)
                return conn

    # established flows, paced to one segment in flight
    size = established_segments * 1460
    old = []
    for index in range(established):
        conn = net.add(new_connection(f"est{index}", start + 5 * index, request=size, response=size))
        conn.client.window = 1
        conn.server.window = 1
        old.append(conn)

    switch = start + switch_after
    b.write("SVC_CTRL0", service_words()[0], switch)
    b.commit(switch)

    legit = []
    for index in range(connections):
        at = switch + 100 + b.rng.randrange(0, spread)
        conn = new_connection(f"c{index}", at, client_mss=b.rng.choice([None, 536, 1300, 1460, 9000]),
                              client_wscale=b.rng.choice([None, 0, 7, 14, 15]), client_sack=b.rng.random() < 0.5,
                              request=b.rng.choice([100, 1000, 1460, 2920]),
                              response=b.rng.choice([100, 1000, 1460, 2920]))
        legit.append(net.add(conn))

    b.trace_info = {"kind": "flood", "headers": headers, "switch": switch,
                    "legit": [list(tuple_of(conn)) for conn in legit],
                    "established": [list(tuple_of(conn)) for conn in old]}

    def record(result):
        b.trace_info["endpoint_errors"] = {conn.name: conn.check() for conn in legit + old if conn.check()}
    b.check(record)


@generator
def capacity_target(b, headers=TRACE_HEADERS, fill=FILL_FLOWS, close_ms=2):
    start = b.setup(inc=10_000, CLOSE_MS=close_ms)
    rng = b.rng
    used = set()
    flows = []

    def open_flow():
        while True:
            conn = Connection(f"f{len(flows)}", random_source(rng), SERVER_NET | rng.randrange(1, 0x10000),
                              rng.randrange(1024, 65536), 80)
            if (conn.client_addr, conn.client_port, conn.server_addr) not in used:
                break
        used.add((conn.client_addr, conn.client_port, conn.server_addr))
        isn = rng.getrandbits(32)
        mss = rng.choice([None, 536, 1460])
        wscale = rng.choice([None, 7])
        sack = rng.random() < 0.5
        cookie = b.cookie(conn, isn, 0, mss, wscale, sack)
        flows.append((conn, isn, cookie, rng.getrandbits(32)))
        return b.packet(conn, SYN, isn, mss=mss, wscale=wscale, sack_ok=sack)

    def handshake_ack(index):
        conn, isn, cookie, _ = flows[index]
        return b.packet(conn, ACK, isn + 1, cookie + 1)

    def server_synack(index):
        conn, isn, _, server_isn = flows[index]
        return b.packet(conn, SYN | ACK, server_isn, isn + 1, inbound=False)

    def fin(index, inbound):
        conn, isn, _, server_isn = flows[index]
        if inbound:
            return b.packet(conn, FIN | ACK, isn + 1, server_isn + 1), False
        return b.packet(conn, FIN | ACK, server_isn + 1, isn + 2, inbound=False), True

    # one step opens a flow and moves the two before it on, and after the fill also closes one
    stream = []
    established = []
    closing = None
    step = 0
    while len(stream) < headers:
        stream.append((open_flow(), False))
        if step >= 1:
            stream.append((handshake_ack(step - 1), False))
        if step >= fill:
            victim = established.pop(rng.randrange(len(established)))
            stream.append(fin(victim, True))
        if step >= 2:
            stream.append((server_synack(step - 2), True))
            established.append(step - 2)
        if closing is not None:
            stream.append(fin(closing, False))
            closing = None
        if step >= fill:
            closing = victim
        step += 1

    for offset, (packet, inside) in enumerate(stream[:headers]):
        b.raw(start + offset, packet, inside)
    b.trace_info = {"kind": "capacity", "headers": headers, "fill": fill}
