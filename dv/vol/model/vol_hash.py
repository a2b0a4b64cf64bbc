import os
import re

from vol_params import M64

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
HASH_PKG = os.path.join(ROOT, "rtl", "shm_vol_hash_pkg.sv")
KEY_BITS = 72
SALT_MASK = M64


class HashPackageError(Exception):
    pass


def _initializer(text, name):
    match = re.search(r"\b" + name + r"\b[^=;]*=\s*(.*?);", text, re.S)
    if not match:
        raise HashPackageError(f"{name} not found in the hash package")
    return re.sub(r"//[^\n]*", "", match.group(1))


def _numbers(body):
    values = []
    for token in re.findall(r"(?:\d+)?'[sS]?[hHdDbB][0-9a-fA-F_xXzZ]+|\b\d[\d_]*\b", body):
        if "'" in token:
            base = token.split("'", 1)[1].lstrip("sS")
            radix = {"h": 16, "d": 10, "b": 2}[base[0].lower()]
            values.append(int(base[1:].replace("_", ""), radix))
        else:
            values.append(int(token.replace("_", "")))
    return values


def _with_top_term(value):
    return value if value >> 32 else value | 1 << 32


def load_package(path=HASH_PKG):
    """Generator polynomials and rotation tables of the meter's hash package, a constant table."""
    if not os.path.isfile(path):
        raise HashPackageError(f"{path} is missing")
    with open(path) as handle:
        text = re.sub(r"/\*.*?\*/", "", handle.read(), flags=re.S)
    rows = [_with_top_term(v) for v in _numbers(_initializer(text, "POLY_ROW"))]
    pol = _numbers(_initializer(text, "POLY_POL_SET"))
    row_rot = _numbers(_initializer(text, "ROW_ROT"))
    pol_rot = _numbers(_initializer(text, "POL_ROT"))
    # a width prefix such as 32'h is read as a number of its own, so keep the last of each pair
    if len(rows) == 8:
        rows = rows[1::2]
    if len(pol) == 2:
        pol = pol[1:]
    # one rotation table for all rows, or one per row
    if len(row_rot) == 16:
        row_rot = row_rot * 4
    if len(rows) != 4 or len(pol) != 1 or len(row_rot) != 64 or len(pol_rot) != 16:
        raise HashPackageError(f"unexpected table sizes: {len(rows)} row polynomials, {len(pol)} policer "
                               f"polynomials, {len(row_rot)} row and {len(pol_rot)} policer rotations")
    align = _numbers(_initializer(text, "V4_ALIGN_ROT")) if "V4_ALIGN_ROT" in text else [0]
    return {"rows": rows, "pol": _with_top_term(pol[0]), "row_rot": [row_rot[16 * r:16 * r + 16] for r in range(4)],
            "pol_rot": pol_rot, "v4_align": align[0]}


def remainder_slow(value, poly):
    degree = poly.bit_length() - 1
    while value.bit_length() - 1 >= degree:
        value ^= poly << (value.bit_length() - 1 - degree)
    return value


class Remainder:
    """v(x) x^32 mod P(x) for a 72-bit v, one table per input byte."""

    def __init__(self, poly, in_bits=KEY_BITS):
        self.poly = poly
        self.tables = []
        for position in range((in_bits + 7) // 8):
            self.tables.append([remainder_slow(byte << (8 * position + 32), poly) for byte in range(256)])

    def __call__(self, value):
        result = 0
        for table in self.tables:
            result ^= table[value & 0xFF]
            value >>= 8
        return result


def rotl(value, amount, width=KEY_BITS):
    amount %= width
    mask = (1 << width) - 1
    value &= mask
    if not amount:
        return value
    return ((value << amount) | (value >> (width - amount))) & mask


def prefix_mask(length, width):
    return ((1 << length) - 1) << (width - length)


class Hasher:
    def __init__(self, prof, package=None):
        self.prof = prof
        self.pkg = package or load_package()
        self.rows = [Remainder(poly) for poly in self.pkg["rows"]]
        self.pol = Remainder(self.pkg["pol"])
        self.index_mask = prof.cms_depth - 1
        self.set_mask = prof.pol_sets - 1
        self.row_cache = {}
        self.pol_cache = {}

    @staticmethod
    def key(desc, direction, v4_len, v6_len):
        addr = (desc >> (128 if direction else 0)) & ((1 << 128) - 1)
        if (desc >> 256) & 1:
            length = v4_len
            prefix = addr & 0xFFFFFFFF & prefix_mask(length, 32)
            ipv6 = 0
        else:
            length = v6_len
            prefix = (addr >> 64) & prefix_mask(length, 64)
            ipv6 = 1
        tag = ipv6 << 7 | direction << 6 | (length - 1)
        return tag << 64 | prefix

    def aligned(self, key):
        """IPv4 keys are turned so that the address sits where an IPv6 prefix starts."""
        return key if key >> (KEY_BITS - 1) else rotl(key, self.pkg["v4_align"])

    def salted_row(self, key, wsalt, row):
        return rotl(self.aligned(key), self.pkg["row_rot"][row][wsalt & 0xF]) ^ (wsalt & SALT_MASK)

    def salted_pol(self, key, psalt):
        return rotl(self.aligned(key), self.pkg["pol_rot"][psalt & 0xF]) ^ (psalt & SALT_MASK)

    def row_remainders(self, key, wsalt):
        return [remainder(self.salted_row(key, wsalt, row)) for row, remainder in enumerate(self.rows)]

    def row_indexes(self, key, wsalt):
        cache_key = (key, wsalt)
        hit = self.row_cache.get(cache_key)
        if hit is None:
            hit = tuple(value & self.index_mask for value in self.row_remainders(key, wsalt))
            if len(self.row_cache) > 400_000:
                self.row_cache.clear()
            self.row_cache[cache_key] = hit
        return hit

    def pol_remainder(self, key, psalt):
        return self.pol(self.salted_pol(key, psalt))

    def pol_set(self, key, psalt):
        if self.prof.pol_sets == 1:
            return 0
        cache_key = (key, psalt)
        hit = self.pol_cache.get(cache_key)
        if hit is None:
            hit = self.pol_remainder(key, psalt) & self.set_mask
            if len(self.pol_cache) > 400_000:
                self.pol_cache.clear()
            self.pol_cache[cache_key] = hit
        return hit

