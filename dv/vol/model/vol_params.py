from dataclasses import dataclass


@dataclass(frozen=True)
class Profile:
    name: str
    cms_depth: int
    count_bits: int
    pol_sets: int
    profiles: int
    threshold_reset: int

    cms_rows: int = 4
    pol_ways: int = 4
    stamp_bits: int = 7
    key_bits: int = 72
    ms_bits: int = 32
    seq_bits: int = 10
    tat_frac: int = 8

    pipe_last: int = 11
    verdict_latency: int = 11
    record_stage: int = 9
    decide_stage: int = 8
    hash_stage: int = 2
    key_stage: int = 1

    vfifo_depth: int = 16
    efifo_depth: int = 64
    efifo_maint_limit: int = 32
    scan_gap: int = 4
    scan_pending_max: int = 15
    psalt_gen_bits: int = 4

    ns_per_ms: int = 1_000_000
    step_limit_ns: int = 1_000_000
    clock_step_ns: int = 3
    window_ms_min: int = 1
    window_ms_max: int = 1000
    scan_interval_min: int = 4
    scan_interval_max: int = 2048

    @property
    def cms_index_bits(self):
        return (self.cms_depth - 1).bit_length()

    @property
    def pol_set_bits(self):
        return (self.pol_sets - 1).bit_length()

    @property
    def count_max(self):
        return (1 << self.count_bits) - 1

    @property
    def stamp_mask(self):
        return (1 << self.stamp_bits) - 1

    @property
    def age_limit(self):
        return 1 << (self.stamp_bits - 1)

    @property
    def pass_age_max(self):
        return (1 << self.stamp_bits) - 1

    @property
    def init_items(self):
        return self.cms_depth

    @property
    def init_done_cycle(self):
        return self.cms_depth + self.pipe_last


# sizes as in shm_vol_pkg
PROFILES = {
    "full": Profile("full", cms_depth=4096, count_bits=32, pol_sets=256, profiles=8, threshold_reset=1000),
    "layout": Profile("layout", cms_depth=1024, count_bits=32, pol_sets=64, profiles=8, threshold_reset=1000),
    "formal": Profile("formal", cms_depth=4, count_bits=16, pol_sets=2, profiles=2, threshold_reset=24),
}

M32 = (1 << 32) - 1
M64 = (1 << 64) - 1
M72 = (1 << 72) - 1

# verdict actions and reasons
ACT_PASS = 0
ACT_MARK = 1
ACT_DROP = 2
ACT_MIRROR = 3
RSN_NOT_LISTED = 0
RSN_CONFORM = 1
RSN_EXCEED = 2
RSN_DETECTED = 3
RSN_REFUSED = 4

# record kinds and causes
REC_INSERT = 1
REC_RELEASE = 2
REC_OVERFLOW = 3
CAUSE_INS_DETECTED = 0
CAUSE_INS_SOFTWARE = 1
CAUSE_REL_EXPIRY = 0
CAUSE_REL_REUSE = 1
CAUSE_REL_REPLACE = 2
CAUSE_REL_DELETE = 3
CAUSE_OVF_FULL = 0
CAUSE_OVF_STALE = 1

# software ops and results
OP_POL_INSERT = 1
OP_POL_DELETE = 2
OP_POL_READ = 3
OP_CMS_READ = 4
RES_OK = 0
RES_NOT_FOUND = 1
RES_UPDATED = 2
RES_FULL = 3
RES_STALE = 4

# register map
REG = {
    "ID": 0x000,
    "STATUS": 0x004,
    "STICKY": 0x008,
    "CTRL": 0x00C,
    "MODE": 0x010,
    "WINDOW_MS": 0x014,
    "THRESHOLD": 0x018,
    "HOLD_MS": 0x01C,
    "SCAN_INTERVAL": 0x020,
    "DETECT_PROFILE": 0x024,
    "ACTIVE_MODE": 0x0C0,
    "ACTIVE_WINDOW_MS": 0x0C4,
    "ACTIVE_THRESHOLD": 0x0C8,
    "ACTIVE_HOLD_MS": 0x0CC,
    "ACTIVE_SCAN_INTERVAL": 0x0D0,
    "ACTIVE_DETECT_PROFILE": 0x0D4,
    "WSALT_LO": 0x0E0,
    "WSALT_HI": 0x0E4,
    "PSALT_LO": 0x0E8,
    "PSALT_HI": 0x0EC,
    "PSALT_GEN": 0x0F0,
    "OP_KEY0": 0x100,
    "OP_KEY1": 0x104,
    "OP_KEY2": 0x108,
    "OP_ARG": 0x10C,
    "OP_CMD": 0x110,
    "OP_STATUS": 0x120,
    "OP_RES_EXPIRY": 0x124,
    "OP_RES_TAT0": 0x128,
    "OP_RES_TAT1": 0x12C,
    "OP_RES_TAT2": 0x130,
    "OP_RES_COUNT0": 0x134,
    "OP_RES_COUNT1": 0x138,
    "OP_RES_COUNT2": 0x13C,
    "OP_RES_COUNT3": 0x140,
    "OP_RES_ESTIMATE": 0x144,
    "CNT_HEADERS": 0x200,
    "CNT_CONFORM": 0x204,
    "CNT_EXCEED": 0x208,
    "CNT_INSERT": 0x20C,
    "CNT_RELEASE": 0x210,
    "CNT_REFUSE": 0x214,
    "CNT_EVT_LOSS": 0x218,
    "CNT_SCAN_WAIT": 0x21C,
    "CNT_TIME_STEP": 0x220,
    "POL_OCCUPANCY": 0x224,
    "MS_NOW": 0x228,
    "EPOCH": 0x22C,
}
PROFILE_REGS = ("RATE", "TOLERANCE", "ACTION")
PROFILE_BASE = 0x040
PROFILE_STRIDE = 16


def profile_reg(field, index):
    return f"PROFILE_{field}{index}"


def register_map(prof):
    regs = dict(REG)
    for index in range(prof.profiles):
        for offset, field in enumerate(PROFILE_REGS):
            regs[profile_reg(field, index)] = PROFILE_BASE + PROFILE_STRIDE * index + 4 * offset
    return regs


ID_VALUE = 0x564F4C10
MODE_RESET = 0x0040_2000
WINDOW_MS_RESET = 100
HOLD_MS_RESET = 10000
SCAN_INTERVAL_RESET = 64
RATE_RESET = 0x0009_0800
TOLERANCE_RESET = 1_000_000
ACTION_RESET = ACT_DROP
