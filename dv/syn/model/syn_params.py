from dataclasses import dataclass

M16 = (1 << 16) - 1
M32 = (1 << 32) - 1
M64 = (1 << 64) - 1
M128 = (1 << 128) - 1

ID_VALUE = 0x53594E10


@dataclass(frozen=True)
class Profile:
    name: str
    sets: int
    ways: int
    fp_bits: int
    count_bits: int

    subtables: int = 4
    services: int = 16
    class_ports: int = 256
    mss_entries: int = 8
    seq_bits: int = 16

    # stage numbers, counted from acceptance at S0
    commit_stage: int = 20
    record_stage: int = 21
    verdict_latency: int = 23
    bank_stages: int = 21
    init_tail: int = 21

    vfifo_depth: int = 32
    efifo_depth: int = 64
    maint_limit: int = 64
    hdr_recs: int = 2
    sw_recs: int = 2
    scan_recs: int = 4
    scan_gap: int = 4
    scan_pending_max: int = 15

    ns_per_ms: int = 1_000_000
    step_limit_ns: int = 1_000_000

    @property
    def set_bits(self):
        return (self.sets - 1).bit_length()

    @property
    def set_mask(self):
        return self.sets - 1

    @property
    def scan_ops(self):
        return self.subtables * self.sets

    @property
    def count_mask(self):
        return (1 << self.count_bits) - 1

    @property
    def init_done_cycle(self):
        return self.sets + self.init_tail

    @property
    def entries(self):
        return self.subtables * self.sets * self.ways


# sizes as in shm_syn_pkg
PROFILES = {
    "full": Profile("full", sets=1024, ways=4, fp_bits=54, count_bits=32),
    "layout": Profile("layout", sets=256, ways=4, fp_bits=54, count_bits=32),
    "formal": Profile("formal", sets=1, ways=2, fp_bits=16, count_bits=16),
}

# descriptor flags
FIN = 0x01
SYN = 0x02
RST = 0x04
PSH = 0x08
ACK = 0x10

PROTO_TCP = 6

# state table rows and columns
ROW_IN_SYN = 0
ROW_IN_ACK = 1
ROW_IN_RST = 2
ROW_IN_OTHER = 3
ROW_OUT_SYNACK = 4
ROW_OUT_RST = 5
ROW_OUT_OTHER = 6
ROW_NONE = 7
ROW_NAMES = ("inbound SYN", "inbound ACK-bearing", "inbound RST", "inbound other", "outbound SYN-ACK",
             "outbound RST", "outbound other", "none")

COL_NO_ENTRY = 0
COL_OPENING = 1
COL_OPEN = 2
COL_PASSTHRU = 3
COL_CLOSING = 4
COL_NONE = 7
COL_NAMES = {0: "no live entry", 1: "OPENING", 2: "OPEN", 3: "PASSTHRU", 4: "CLOSING", 7: "none"}

MODE_BYPASS = 0
MODE_LEARN = 1
MODE_PROTECT = 2
MODE_NAMES = ("bypass", "learn", "protect")

ACT_PASS = 0
ACT_DROP = 1
ACT_SYNACK = 2
ACT_OPEN = 3
ACT_ESTABLISH = 4
ACT_FORWARD = 5
ACT_RESET = 6
ACTION_NAMES = ("PASS", "DROP", "SYNACK", "OPEN", "ESTABLISH", "FORWARD", "RESET")

REASONS = ("unprotected", "spoofed", "untracked", "cookie sent", "cookie valid", "table full", "bad cookie",
           "grace pass", "no flow", "invalid", "opening", "open again", "SYN on opening", "client reset",
           "established", "establish again", "server reset", "learned", "learn refused", "tracked",
           "SYN on tracked", "reused", "SYN on closing")
RSN = {name: index for index, name in enumerate(REASONS)}

PHASE_OPENING = 0
PHASE_OPEN = 1
PHASE_CLOSING = 2

# records
REC_INSERT = 1
REC_RELEASE = 2
REC_OVERFLOW = 3
INS_COOKIE = 0
INS_LEARNED = 1
INS_SOFTWARE = 2
REL_IDLE = 0
REL_HANDSHAKE = 1
REL_CLOSED = 2
REL_CLIENT_RESET = 3
REL_SERVER_RESET = 4
REL_REUSE = 5
REL_REPLACE = 6
REL_SOFTWARE = 7
REL_CLEAR = 8
REL_CAUSES = 9

# software ops
OP_INSERT = 1
OP_DELETE = 2
OP_READ = 3
RES_OK = 0
RES_NOT_FOUND = 1
RES_UPDATED = 2
RES_FULL = 3

# register reset values
HANDSHAKE_MS_RESET = 5000
IDLE_MS_RESET = 300000
CLOSE_MS_RESET = 10000
GRACE_MS_RESET = 10000
SLOT_SEC_RESET = 8
SCAN_INTERVAL_RESET = 64
MSS_TABLE_RESET = (536, 1220, 1300, 1360, 1400, 1440, 1452, 1460)
SVC_ADVERTISE_RESET = 0x000005B4

COUNTERS = ("CNT_HEADERS", "CNT_COOKIES_SENT", "CNT_COOKIES_VALID", "CNT_COOKIES_FAILED", "CNT_REFUSED",
            "CNT_OPENED", "CNT_ESTABLISHED", "CNT_LEARNED", "CNT_EVT_LOSS", "CNT_TIME_STEP", "CNT_SCAN_WAIT")
DROP_COUNTERS = ("CNT_DROP_SPOOFED", "CNT_DROP_TABLE_FULL", "CNT_DROP_BAD_COOKIE", "CNT_DROP_NO_FLOW",
                 "CNT_DROP_INVALID", "CNT_DROP_OPENING", "CNT_DROP_CLIENT_RESET")
DROP_REASONS = ("spoofed", "table full", "bad cookie", "no flow", "invalid", "opening", "client reset")


def register_map():
    regs = {"ID": 0x000, "STATUS": 0x004, "STICKY": 0x008, "CTRL": 0x00C, "HANDSHAKE_MS": 0x010,
            "IDLE_MS": 0x014, "CLOSE_MS": 0x018, "GRACE_MS": 0x01C, "SLOT_SEC": 0x020, "SCAN_INTERVAL": 0x024,
            "OP_PORTS": 0x320, "OP_VALUE": 0x324, "OP_CMD": 0x328, "OP_STATUS": 0x330, "OP_RES_VALUE": 0x334,
            "OP_RES_EXPIRY": 0x338, "OCCUPANCY": 0x42C, "MS_NOW": 0x430, "SLOT_NOW": 0x434}
    for index in range(4):
        regs[f"KEY{index}"] = 0x030 + 4 * index
        regs[f"OP_CLIENT{index}"] = 0x300 + 4 * index
        regs[f"OP_SERVER{index}"] = 0x310 + 4 * index
    for index in range(8):
        regs[f"MSS_TABLE{index}"] = 0x040 + 4 * index
        regs[f"PORT_CLASS{index}"] = 0x060 + 4 * index
    for service in range(16):
        base = 0x100 + 32 * service
        regs[f"SVC_CTRL{service}"] = base
        regs[f"SVC_PORTS{service}"] = base + 0x4
        regs[f"SVC_ADVERTISE{service}"] = base + 0x8
        for index in range(4):
            regs[f"SVC_PREFIX{index}_{service}"] = base + 0x10 + 4 * index
    for index, name in enumerate(COUNTERS):
        regs[name] = 0x400 + 4 * index
    for cause in range(REL_CAUSES):
        regs[f"CNT_RELEASE{cause}"] = 0x440 + 4 * cause
    for index, name in enumerate(DROP_COUNTERS):
        regs[name] = 0x480 + 4 * index
    return regs


REG = register_map()


# field packing

def ipv4_mapped(addr):
    return 0xFFFF << 32 | (addr & M32)


def make_desc(src, dst, ipv4=True, src_port=40000, dst_port=80, flags=ACK, seq=0, ack=0, ingress_port=0,
              protocol=PROTO_TCP, tcp_present=True, mss=None, wscale=None, sack_ok=False, frame_len=64, junk=0):
    """Descriptor word. junk fills the ignored bits (upper IPv4 address bits, reserved fields)."""
    if ipv4:
        src = (src & M32) | ((junk & ((1 << 96) - 1)) << 32)
        dst = (dst & M32) | (((junk >> 17) & ((1 << 96) - 1)) << 32)
    word = src & M128
    word |= (dst & M128) << 128
    word |= int(ipv4) << 256
    word |= ((junk >> 5) & 0x7F) << 257
    word |= (src_port & M16) << 264
    word |= (dst_port & M16) << 280
    word |= (protocol & 0xFF) << 296
    word |= (ingress_port & M16) << 304
    word |= (frame_len & M16) << 320
    word |= ((junk >> 40) & M16) << 336
    word |= (seq & M32) << 352
    word |= (ack & M32) << 384
    word |= (flags & 0xFF) << 416
    word |= ((mss or 0) & M16) << 424
    word |= ((wscale or 0) & 0xF) << 440
    word |= int(tcp_present) << 444
    word |= int(mss is not None) << 445
    word |= int(wscale is not None) << 446
    word |= int(sack_ok) << 447
    return word


@dataclass
class Desc:
    src: int
    dst: int
    ipv4: bool
    src_port: int
    dst_port: int
    protocol: int
    ingress_port: int
    seq: int
    ack: int
    flags: int
    mss: int
    wscale: int
    tcp_present: bool
    mss_present: bool
    wscale_present: bool
    sack_ok: bool


def parse_desc(word):
    ipv4 = bool((word >> 256) & 1)
    src = word & M128
    dst = (word >> 128) & M128
    if ipv4:
        src &= M32
        dst &= M32
    return Desc(src=src, dst=dst, ipv4=ipv4, src_port=(word >> 264) & M16, dst_port=(word >> 280) & M16,
                protocol=(word >> 296) & 0xFF, ingress_port=(word >> 304) & M16, seq=(word >> 352) & M32,
                ack=(word >> 384) & M32, flags=(word >> 416) & 0xFF, mss=(word >> 424) & M16,
                wscale=(word >> 440) & 0xF, tcp_present=bool((word >> 444) & 1),
                mss_present=bool((word >> 445) & 1), wscale_present=bool((word >> 446) & 1),
                sack_ok=bool((word >> 447) & 1))


def pack_verdict(value=0, mss=0, wscale=0, sack=0, outbound=0, action=0, reason=0, row=ROW_NONE, column=COL_NONE,
                 service=0, seq=0):
    return ((value & M32) | (mss & M16) << 32 | (wscale & 0xF) << 48 | (sack & 1) << 52 | (outbound & 1) << 53
            | (action & 7) << 56 | (reason & 0x1F) << 59 | (row & 7) << 64 | (column & 7) << 67
            | (service & 0xF) << 70 | (seq & M16) << 80)


def unpack_verdict(word):
    return {"value": word & M32, "mss": (word >> 32) & M16, "wscale": (word >> 48) & 0xF,
            "sack": (word >> 52) & 1, "outbound": (word >> 53) & 1, "action": (word >> 56) & 7,
            "reason": (word >> 59) & 0x1F, "row": (word >> 64) & 7, "column": (word >> 67) & 7,
            "service": (word >> 70) & 0xF, "seq": (word >> 80) & M16}


def pack_state(phase=0, valid=0, fin_in=0, fin_out=0, learned=0, ipv4=0):
    return (phase & 3) | valid << 2 | fin_in << 3 | fin_out << 4 | learned << 5 | ipv4 << 6


def pack_record(kind, cause=0, subtable=0, way=0, set_index=0, state=0, ms=0, fp=0, value=0, expiry=0, tup=None):
    word = (kind & 0xF) | (cause & 0xF) << 4 | (subtable & 0xF) << 8 | (way & 0xF) << 12
    word |= (set_index & M16) << 16 | (state & 0xFF) << 32 | (ms & M32) << 64 | (fp & M64) << 96
    word |= (value & M32) << 160 | (expiry & M32) << 192
    if tup is not None:
        client_addr, server_addr, client_port, server_port = tup
        word |= (client_port & M16) << 224 | (server_port & M16) << 240
        word |= (client_addr & M128) << 256 | (server_addr & M128) << 384
    return word


def unpack_record(word):
    return {"kind": word & 0xF, "cause": (word >> 4) & 0xF, "subtable": (word >> 8) & 0xF,
            "way": (word >> 12) & 0xF, "set": (word >> 16) & M16, "state": (word >> 32) & 0xFF,
            "ms": (word >> 64) & M32, "fp": (word >> 96) & M64, "value": (word >> 160) & M32,
            "expiry": (word >> 192) & M32, "client_port": (word >> 224) & M16,
            "server_port": (word >> 240) & M16, "client_addr": (word >> 256) & M128,
            "server_addr": (word >> 384) & M128}
