from syn_params import ACK, MODE_BYPASS
from syn_scenarios import expect, generator, reasons_of, service_words


@generator
def opening_acks_counted(b, count=4, gap=24):
    """ACKs with a wrong cookie meet OPENING entries while the service protects, and again after a commit
    has put it in bypass mode. Only the first ones count as failing cookies, so the counter read shows
    the mode that each header carried to the verdict stage, whatever a stale mode would be."""
    start = b.setup()
    flows = []
    for index in range(count):
        conn = b.connection(f"c{index}", start)
        isn = b.rng.getrandbits(32)
        flows.append((conn, isn, b.cookie(conn, isn, 0, 1460, 7, True)))

    at = start
    for conn, isn, cookie in flows:
        b.raw(at, b.packet(conn, ACK, isn + 1, cookie + 1))
        b.raw(at + 3, b.packet(conn, ACK, isn + 1, cookie + 2))
        at += gap
    b.reads(["CNT_COOKIES_FAILED", "CNT_DROP_OPENING"], at + 40)

    b.write("SVC_CTRL0", service_words(mode=MODE_BYPASS)[0], at + 60)
    at = b.commit(at + 60) + 40
    for conn, isn, cookie in flows:
        b.raw(at, b.packet(conn, ACK, isn + 1, cookie + 2))
        at += gap
    b.reads(["CNT_COOKIES_FAILED", "CNT_DROP_OPENING"], at + 40)

    def check(result):
        seen = reasons_of(result)
        expect(seen.count("cookie valid") == count, f"reasons {seen}")
        expect(seen.count("opening") == 2 * count, f"reasons {seen}")
    b.check(check)
