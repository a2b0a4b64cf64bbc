from syn_params import M32, RST, SYN, ACK, REASONS, REC_INSERT, REC_RELEASE, unpack_verdict
from syn_scenarios import expect, expect_network, generator, reasons_of, records
from syn_tcp import Packet


@generator
def slot_commit_handshakes(b, count=6, lead=60):
    """Handshakes whose SYN comes before a slot-length commit and whose ACK comes after it. The new length
    applies only from the next advance, so every cookie stays valid."""
    start = b.setup(SLOT_SEC=1)
    first = b.probe(start + 8100).trace["slot"][0]
    commit_at = first + 500
    net = b.network()
    conns = []
    for index in range(count):
        conns.append(net.add(b.connection(f"c{index}", commit_at - lead + 10 * index, request=1000,
                                          response=1000)))
    b.write("SLOT_SEC", 4, commit_at)
    b.commit(commit_at)
    b.reads(["SLOT_NOW", "SLOT_SEC"], commit_at + 400)
    expect_network(b)

    def check(result):
        commits = [cycle for cycle in result.trace["commit"] if cycle >= commit_at]
        expect(commits, "the slot-length commit did not apply")
        expect("bad cookie" not in reasons_of(result), "a cookie failed across the commit")
        inserts = records(result, REC_INSERT)
        expect(len(inserts) == count, f"{len(inserts)} inserts, expected one per connection")
        cookies = [item.cycle for _, item in result.verdict_items
                   if REASONS[unpack_verdict(item.verdict)["reason"]] == "cookie sent"]
        valid = [item.cycle for _, item in result.verdict_items
                 if REASONS[unpack_verdict(item.verdict)["reason"]] == "cookie valid"]
        straddling = sum(1 for syn, ack in zip(cookies, valid) if syn < commits[0] < ack)
        expect(straddling >= count // 2, f"only {straddling} handshakes have the commit between SYN and ACK")
    b.check(check)


@generator
def spoofed_rst_short_close(b, close_ms=60, rsts=4):
    """RSTs with the client's own tuple while a long transfer runs, with a close timeout far shorter than
    the transfer. Each RST moves the entry to CLOSING and the next header returns it to OPEN, so the
    entry never expires under the live flow."""
    start = b.setup(CLOSE_MS=close_ms)
    net = b.network()
    conn = net.add(b.connection("victim", start, request=146_000, response=146_000))
    conn.client.window = 1
    conn.server.window = 1
    for index in range(rsts):
        spoof = Packet(conn.client_addr, conn.server_addr, conn.client_port, conn.server_port, RST,
                       b.rng.getrandbits(32), 0)
        net.inject(start + 300 + 400 * index, spoof)
    expect_network(b)

    def check(result):
        expect(not records(result, REC_RELEASE), "the live flow was released")
        expect(result.end > start + 300 + 400 * rsts + close_ms, "the transfer ended before the last close timeout")
    b.check(check)


@generator
def forged_server_on_opening(b):
    """An outside host forges the server's SYN-ACK and RST while each flow is OPENING. Both come from an
    outside port with the server's source address and are dropped as spoofed, so the offset and the entry
    stay as the real server makes them."""
    start = b.setup()
    net = b.network()
    forged = [(SYN | ACK, "synack"), (RST, "rst")]
    for index, (flags, name) in enumerate(forged):
        conn = net.add(b.connection(name, start + 5 * index, request=3000, response=3000))

        def forge(model, cycle, conn=conn, flags=flags):
            packet = Packet(conn.server_addr, conn.client_addr, conn.server_port, conn.client_port, flags,
                            b.rng.getrandbits(32), (conn.client.iss + 1) & M32)
            net.inject(cycle + 20, packet)
        net.when(lambda conn=conn: conn.client.state == "ESTABLISHED", forge)
    expect_network(b)

    def check(result):
        seen = reasons_of(result)
        expect(seen.count("spoofed") == len(forged), f"{seen.count('spoofed')} spoofed drops")
        expect(not [r for r in records(result, REC_RELEASE)], "a forged header released a flow")
    b.check(check)
