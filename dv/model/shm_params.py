from dataclasses import dataclass


@dataclass(frozen=True)
class Profile:
    name: str
    sk_sets: int
    bl_sets: int
    bm_bits: int
    threshold_reset: int

    sk_ways: int = 2
    bl_ways: int = 4
    stamp_bits: int = 8
    fp_bits: int = 32
    key_bits: int = 64
    ms_bits: int = 32
    seq_bits: int = 10
    admit_bits: int = 3

    pipe_last: int = 11
    verdict_latency: int = 11
    record_stage: int = 9
    result_stage: int = 10
    decide_stage: int = 8
    hash_stage: int = 2

    vfifo_depth: int = 16
    efifo_depth: int = 64
    efifo_maint_limit: int = 32
    recs_per_item: int = 4
    scan_gap: int = 4
    scan_pending_max: int = 15
    bsalt_gen_bits: int = 4

    ns_per_ms: int = 1_000_000
    step_limit_ns: int = 1_000_000
    window_ms_min: int = 1
    window_ms_max: int = 60_000
    scan_interval_min: int = 4
    scan_interval_max: int = 2048

    @property
    def sk_set_bits(self):
        return (self.sk_sets - 1).bit_length()

    @property
    def bl_set_bits(self):
        return (self.bl_sets - 1).bit_length()

    @property
    def bit_index_bits(self):
        return (self.bm_bits - 1).bit_length()

    @property
    def init_items(self):
        return self.sk_sets

    @property
    def init_done_cycle(self):
        return self.sk_sets + self.pipe_last


# sizes as in shm_pkg
PROFILES = {
    "full": Profile("full", sk_sets=8192, bl_sets=1024, bm_bits=128, threshold_reset=50),
    "layout": Profile("layout", sk_sets=2048, bl_sets=256, bm_bits=128, threshold_reset=50),
    "formal": Profile("formal", sk_sets=4, bl_sets=1, bm_bits=16, threshold_reset=6),
}

PROTO_TCP = 6
PROTO_UDP = 17
PROTO_SCTP = 132
PROTO_UDPLITE = 136
PORT_PROTOCOLS = (PROTO_TCP, PROTO_UDP, PROTO_SCTP, PROTO_UDPLITE)

KEY_TAG_V4_32 = 0x0001
KEY_TAG_V4_24 = 0x0002

# verdict reasons
RSN_COUNTED = 0
RSN_UNTRACKED = 1
RSN_NOT_COUNTED = 2
RSN_LISTED = 3
RSN_CROSSING = 4
RSN_REFUSED = 5
RSN_REPORTED = 6

# record kinds and causes
REC_INSERT = 1
REC_RELEASE = 2
REC_OVERFLOW = 3
CAUSE_INS_CROSSING = 0
CAUSE_INS_SOFTWARE = 1
CAUSE_INS_RETRY = 2
CAUSE_REL_EXPIRY = 0
CAUSE_REL_REFRESH = 1
CAUSE_REL_REPLACE = 2
CAUSE_REL_DELETE = 3
CAUSE_OVF_FULL = 0
CAUSE_OVF_STALE = 1

# software ops and results
OP_BL_INSERT = 1
OP_BL_DELETE = 2
OP_BL_READ = 3
OP_SK_INSERT = 4
OP_SK_DELETE = 5
OP_SK_READ = 6
RES_OK = 0
RES_NOT_FOUND = 1
RES_EXISTS = 2
RES_FULL = 3
RES_STALE = 4

FIELD_ADDR = 0
FIELD_PORT = 1
FIELD_PAIR = 2

ACT_PASS = 0
ACT_MARK = 1
ACT_DROP = 2
ACT_MIRROR = 3

# register map
REG = {
    "ID": 0x000,
    "STATUS": 0x004,
    "STICKY": 0x008,
    "CTRL": 0x00C,
    "MODE": 0x010,
    "WINDOW_MS": 0x014,
    "THRESHOLD": 0x018,
    "BLOCK_MS": 0x01C,
    "SCAN_INTERVAL": 0x020,
    "ACTIVE_MODE": 0x030,
    "ACTIVE_WINDOW_MS": 0x034,
    "ACTIVE_THRESHOLD": 0x038,
    "ACTIVE_BLOCK_MS": 0x03C,
    "ACTIVE_SCAN_INTERVAL": 0x040,
    "WSALT_LO": 0x050,
    "WSALT_HI": 0x054,
    "BSALT_LO": 0x058,
    "BSALT_HI": 0x05C,
    "BSALT_GEN": 0x060,
    "OP_KEY_LO": 0x080,
    "OP_KEY_HI": 0x084,
    "OP_ARG": 0x088,
    "OP_CMD": 0x08C,
    "OP_BITMAP0": 0x090,
    "OP_BITMAP1": 0x094,
    "OP_BITMAP2": 0x098,
    "OP_BITMAP3": 0x09C,
    "OP_STATUS": 0x0A0,
    "OP_RES_EXPIRY": 0x0A4,
    "OP_RES_SLOT": 0x0A8,
    "OP_RES_BITMAP0": 0x0B0,
    "OP_RES_BITMAP1": 0x0B4,
    "OP_RES_BITMAP2": 0x0B8,
    "OP_RES_BITMAP3": 0x0BC,
    "CNT_HEADERS": 0x100,
    "CNT_PASS": 0x104,
    "CNT_MARK": 0x108,
    "CNT_DROP": 0x10C,
    "CNT_MIRROR": 0x110,
    "CNT_INSERT": 0x114,
    "CNT_RELEASE": 0x118,
    "CNT_OVERFLOW": 0x11C,
    "CNT_EVT_LOSS": 0x120,
    "CNT_SCAN_WAIT": 0x124,
    "CNT_TIME_STEP": 0x128,
    "BL_OCCUPANCY": 0x12C,
    "MS_NOW": 0x130,
    "EPOCH": 0x134,
}
REG_NAME = {addr: name for name, addr in REG.items()}
ID_VALUE = 0x53434410
