from syn_params import REASONS, REC_INSERT, unpack_verdict
from syn_scenarios import expect, expect_network, generator, reasons_of, records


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
