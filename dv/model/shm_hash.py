from gf2 import Remainder

M64 = (1 << 64) - 1
M144 = (1 << 144) - 1

POLY_SK_SET = 0x1_06CE_AB81
POLY_FP = 0x1_A58A_9049
POLY_BM_BIT = 0x1_AD4A_8133
POLY_BL_SET = 0x1_5EC6_0385
POLY_FOLD_UPPER = 0x1_4014_1E0D
POLY_FOLD_LOWER = 0x1_DDEC_B92B
POLYS = {
    "P1": POLY_SK_SET, "P2": POLY_FP, "P3": POLY_BM_BIT,
    "P4": POLY_BL_SET, "P5": POLY_FOLD_UPPER, "P6": POLY_FOLD_LOWER,
}

KEY_ROT = (0, 7, 8, 9, 22, 25, 26, 31, 44, 45, 46, 49, 56, 58, 60, 61)
FIELD_ROT = (3, 19, 31, 46, 47, 48, 62, 63, 64, 65, 74, 79, 80, 81, 88, 97)

KEY_TAG_V4_32 = 0x0001
KEY_TAG_V4_24 = 0x0002


def rotl(value, amount, width):
    amount %= width
    mask = (1 << width) - 1
    value &= mask
    if not amount:
        return value
    return ((value << amount) | (value >> (width - amount))) & mask


class Hasher:
    """Keys, counted fields and salted remainders as the Hashes document defines them."""

    def __init__(self, prof):
        self.prof = prof
        self.sk_set_mask = prof.sk_sets - 1
        self.bl_set_mask = prof.bl_sets - 1
        self.bit_mask = prof.bm_bits - 1
        self.bit_width = prof.bit_index_bits
        # R_P(v) is v(x) x^32 mod P, so the tables cover the input shifted up by 32
        self.r_set = Remainder(POLY_SK_SET, 64 + 32)
        self.r_fp = Remainder(POLY_FP, 64 + 32)
        self.r_bit = Remainder(POLY_BM_BIT, 144 + 32)
        self.r_bl = Remainder(POLY_BL_SET, 64 + 32)
        self.r_upper = Remainder(POLY_FOLD_UPPER, 128 + 32)
        self.r_lower = Remainder(POLY_FOLD_LOWER, 128 + 32)
        self.sk_cache = {}
        self.bl_cache = {}

    # remainders

    def rem(self, name, value):
        table = {"P1": self.r_set, "P2": self.r_fp, "P3": self.r_bit, "P4": self.r_bl,
                 "P5": self.r_upper, "P6": self.r_lower}[name]
        return table(value << 32)

    # key and field

    def key(self, desc, v4_prefix24, v6_fold128):
        src = desc & ((1 << 128) - 1)
        if (desc >> 256) & 1:
            addr = src & 0xFFFFFFFF
            if v4_prefix24:
                return KEY_TAG_V4_24 << 48 | (addr >> 8)
            return KEY_TAG_V4_32 << 48 | addr
        if v6_fold128:
            return self.r_upper(src << 32) << 32 | self.r_lower(src << 32)
        return src >> 64

    def other_key(self, desc, v4_prefix24, v6_fold128):
        if (desc >> 256) & 1:
            return self.key(desc, 1 - v4_prefix24, v6_fold128)
        return self.key(desc, v4_prefix24, 1 - v6_fold128)

    @staticmethod
    def field(desc, mode):
        dst = (desc >> 128) & ((1 << 128) - 1)
        if (desc >> 256) & 1:
            dst &= 0xFFFFFFFF
        port = (desc >> 280) & 0xFFFF
        if mode == 1:
            return port
        if mode == 2:
            return dst << 16 | port
        return dst << 16

    # salted remainders

    def sketch_index(self, key, wsalt):
        cache_key = (key, wsalt)
        hit = self.sk_cache.get(cache_key)
        if hit is None:
            salted = rotl(key, KEY_ROT[wsalt & 0xF], 64) ^ wsalt
            hit = (self.r_set(salted << 32) & self.sk_set_mask, self.r_fp(salted << 32))
            if len(self.sk_cache) > 500_000:
                self.sk_cache.clear()
            self.sk_cache[cache_key] = hit
        return hit

    def bit_hash(self, field, wsalt):
        salted = rotl(field, FIELD_ROT[(wsalt >> 4) & 0xF], 144) ^ wsalt
        return self.r_bit(salted << 32)

    @staticmethod
    def admitted(h, fp):
        return (h ^ (fp >> 29)) & 7 == 0

    def bit_index(self, desc, mode, wsalt, fp=None):
        """Bitmap bit and admission. Without fp, the fingerprint is that of the /32 or /64 key."""
        if fp is None:
            fp = self.sketch_index(self.key(desc, 0, 0), wsalt)[1]
        h = self.bit_hash(self.field(desc, mode), wsalt)
        return h & self.bit_mask, self.admitted(h, fp)

    def blacklist_index(self, key, bsalt):
        if self.prof.bl_sets == 1:
            return 0
        cache_key = (key, bsalt)
        hit = self.bl_cache.get(cache_key)
        if hit is None:
            salted = rotl(key, KEY_ROT[bsalt & 0xF], 64) ^ bsalt
            hit = self.r_bl(salted << 32) & self.bl_set_mask
            if len(self.bl_cache) > 500_000:
                self.bl_cache.clear()
            self.bl_cache[cache_key] = hit
        return hit
