from syn_params import REG, SYN, ACK, REC_OVERFLOW, REC_RELEASE
from syn_scenarios import expect, generator, op_results, raw_tuple, records, results_of, sw_op


@generator
def regmap_holes(b):
    """Accesses that decode to no register: unaligned addresses, the unused word of a service block
    and addresses past the counters, read and written. Reads of the operand and command registers of a
    software op that was never started return what was written."""
    start = b.setup()
    holes = [REG["KEY0"] + 1, REG["OP_VALUE"] + 2, REG["SVC_CTRL0"] + 0xC, REG["SVC_CTRL15"] + 0xC, 0x4F8]
    at = start
    for addr in holes:
        b.write(addr, 0xFFFF_FFFF, at)
    for index in range(4):
        b.write(f"OP_SERVER{index}", 0x1111_1111 * (index + 1), at)
    for addr in holes:
        b.read(addr, at + 40)
    b.reads([f"OP_SERVER{index}" for index in range(4)] + ["OP_CMD", "OP_CLIENT0", "OP_PORTS"], at + 40)

    def check(result):
        responses = [entry[2] for entry in result.axi if entry[0] == "B"]
        expect(responses.count(2) >= len(holes), f"{responses.count(2)} refused writes")
        servers = [value for index in range(4) for _, _, _, value, _ in results_of(result, f"OP_SERVER{index}")]
        expect(servers == [0x1111_1111 * (index + 1) for index in range(4)], f"operand reads {servers}")
    b.check(check)


@generator
def sw_insert_full(b):
    """Every way of the four candidate sets holds a live flow. A header insert is refused with an
    overflow record, a software insert of another flow is refused with the result full, and a software
    insert of a stored flow still rewrites it in place."""
    start = b.setup(HANDSHAKE_MS=100_000, SCAN_INTERVAL=2048)
    flows = []
    at = start
    for index in range(b.prof.entries + 1):
        conn = b.connection(f"f{index}", start)
        isn = b.rng.getrandbits(32)
        b.raw(at, b.packet(conn, ACK, isn + 1, b.cookie(conn, isn, 0, 1460, 7, True) + 1))
        flows.append(conn)
        at += 2
    extra = b.connection("extra", start)
    at = op_results(b, sw_op(b, 1, raw_tuple(extra), at + 40, value=0x1234) + 30)
    at = op_results(b, sw_op(b, 1, raw_tuple(flows[0]), at + 10, value=0x4321) + 30)
    b.reads(["OCCUPANCY", "CNT_REFUSED"], at + 10)

    def check(result):
        codes = [(value >> 4) & 7 for _, _, _, value, _ in results_of(result, "OP_STATUS")]
        expect(codes == [3, 2], f"op results {codes}")
        expect(len(records(result, REC_OVERFLOW)) >= 1, "no overflow record")
    b.check(check)


@generator
def replace_last_subtable(b, handshake_ms=20):
    """With one set per sub-table, eight cookies fill the four sets in turn. The server answers all but
    the two flows of the last sub-table, whose OPENING entries then expire, so a new flow finds that
    sub-table with the most available ways and no free one, and replaces an expired entry there."""
    start = b.setup(HANDSHAKE_MS=handshake_ms, IDLE_MS=100_000, SCAN_INTERVAL=2048)
    flows = []
    at = start
    for index in range(b.prof.entries):
        conn = b.connection(f"f{index}", start)
        isn = b.rng.getrandbits(32)
        b.raw(at, b.packet(conn, ACK, isn + 1, b.cookie(conn, isn, 0, 1460, 7, True) + 1))
        flows.append((conn, isn))
        at += 2
    last = b.prof.subtables - 1
    for index, (conn, isn) in enumerate(flows):
        if index % b.prof.subtables != last:
            b.raw(at, b.packet(conn, SYN | ACK, b.rng.getrandbits(32), isn + 1, inbound=False), inside=True)
            at += 2
    conn = b.connection("late", start)
    isn = b.rng.getrandbits(32)
    b.raw(at + handshake_ms + 5, b.packet(conn, ACK, isn + 1, b.cookie(conn, isn, 0, 1460, 7, True) + 1))
    b.reads(["OCCUPANCY", "CNT_RELEASE6"], at + handshake_ms + 60)

    def check(result):
        replaced = [r for r in records(result, REC_RELEASE) if r["cause"] == 6]
        expect([r["subtable"] for r in replaced] == [last], f"replacements {replaced}")
    b.check(check)
