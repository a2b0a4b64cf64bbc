#!/usr/bin/env python3
"""Choose the hash generator polynomials and salt rotations of both blocks, check
them with galois and write rtl/shm_hash_pkg.sv and rtl/shm_vol_hash_pkg.sv."""

import argparse
import pathlib
import re
import sys

import galois
import numpy as np

SEED = 333
DEGREE = 32
ROT_ENTRIES = 16
SKETCH_ROT_MIN = 20
KEY_BITS = 64
FIELD_W = 144
PORT_BITS = 16
SALT_W = 64
ADMIT_BITS = 3
SWEEP_BASE = 0x0A000000
SWEEP_COUNT = 128
EXAMPLE_KEY = 0x0001_0000_C000_0201
ADMIT_BLOCK_BITS = 4

ROOT = pathlib.Path(__file__).resolve().parent.parent
PKG_IN = ROOT / "rtl" / "shm_pkg.sv"
PKG_OUT = ROOT / "rtl" / "shm_hash_pkg.sv"
VOL_PKG_IN = ROOT / "rtl" / "shm_vol_pkg.sv"
VOL_PKG_OUT = ROOT / "rtl" / "shm_vol_hash_pkg.sv"

GF2 = galois.GF2
X32 = galois.Poly.Int(1 << DEGREE)

POLY_NAMES = [
    "POLY_SK_SET",
    "POLY_FP",
    "POLY_BM_BIT",
    "POLY_BL_SET",
    "POLY_FOLD_UPPER",
    "POLY_FOLD_LOWER",
]


def fail(message):
    print(f"gen_hash_pkg: error: {message}", file=sys.stderr)
    sys.exit(1)


# size profiles


def clog2(value):
    return (value - 1).bit_length()


def read_profiles(path):
    text = path.read_text()
    match = re.search(
        r"`ifdef SHM_SIZE_FORMAL(.*?)`elsif SHM_SIZE_LAYOUT(.*?)`else(.*?)`endif",
        text,
        re.S,
    )
    if not match:
        fail(f"size profile block not found in {path.name}")
    admit = re.search(r"localparam int ADMIT_BITS = (\d+);", text)
    if not admit or int(admit.group(1)) != ADMIT_BITS:
        fail(f"ADMIT_BITS in {path.name} is not {ADMIT_BITS}")
    profiles = {}
    for name, body in zip(("formal", "layout", "full"), match.groups()):
        values = {}
        for field in ("SK_SETS", "BL_SETS", "BM_BITS"):
            found = re.search(rf"localparam int {field} = (\d+);", body)
            if not found:
                fail(f"{field} missing from the {name} profile in {path.name}")
            values[field] = int(found.group(1))
        sk_sets = values["SK_SETS"]
        bl_sets = values["BL_SETS"]
        bm_bits = values["BM_BITS"]
        profiles[name] = {
            "SK_SETS": sk_sets,
            "BL_SETS": bl_sets,
            "BM_BITS": bm_bits,
            "SK_SET_W": clog2(sk_sets),
            "BL_SET_W": clog2(bl_sets) if bl_sets > 1 else 1,
            "BM_IDX_W": clog2(bm_bits),
        }
    return profiles


# screening of candidate batches with numpy


def columns(polys, count):
    """Column j of each candidate is x^(j+32) mod P, bit i the coefficient of x^i."""
    low = polys.astype(np.uint32)
    column = low.copy()
    result = np.empty((len(polys), count), dtype=np.uint32)
    for j in range(count):
        result[:, j] = column
        carry = (column >> np.uint32(DEGREE - 1)).astype(bool)
        column = (column << np.uint32(1)) ^ np.where(carry, low, np.uint32(0))
    return result


def independent(vectors, k):
    """Rows of vectors hold k vectors of k bits; true where they span GF(2)^k."""
    vectors = vectors.copy()
    rows = np.arange(len(vectors))
    used = np.zeros(vectors.shape, dtype=bool)
    result = np.ones(len(vectors), dtype=bool)
    for bit in range(k):
        has_bit = ((vectors >> np.uint32(bit)) & np.uint32(1)).astype(bool)
        candidates = has_bit & ~used
        found = candidates.any(axis=1)
        result &= found
        pivot_index = candidates.argmax(axis=1)
        pivot = vectors[rows, pivot_index]
        used[rows, pivot_index] |= found
        has_bit[rows, pivot_index] = False
        clear = has_bit & found[:, None]
        vectors ^= np.where(clear, pivot[:, None], np.uint32(0))
    return result


def key_positions(rotation, k):
    return [(j + rotation) % KEY_BITS for j in range(k)]


def address_positions(rotation, k):
    return [(PORT_BITS + j + rotation) % FIELD_W for j in range(k)]


def port_positions(rotation, k):
    return [(j + rotation) % FIELD_W for j in range(k)]


def permitted(polys, width, rotations, sizes, position_sets, minimum):
    """Per candidate, a bit mask of the rotations that pass every test."""
    cols = columns(polys, width)
    pair_candidate = np.repeat(np.arange(len(polys)), len(rotations))
    pair_rotation = np.tile(np.array(rotations), len(polys))
    for k in sizes:
        for position_set in position_sets:
            positions = np.array([position_set(r, k) for r in range(width)])
            vectors = cols[pair_candidate[:, None], positions[pair_rotation]]
            vectors &= np.uint32((1 << k) - 1)
            keep = independent(vectors, k)
            pair_candidate = pair_candidate[keep]
            pair_rotation = pair_rotation[keep]
        counts = np.bincount(pair_candidate, minlength=len(polys))
        keep = counts[pair_candidate] >= minimum
        pair_candidate = pair_candidate[keep]
        pair_rotation = pair_rotation[keep]
    masks = [0] * len(polys)
    for candidate, rotation in zip(pair_candidate.tolist(), pair_rotation.tolist()):
        masks[candidate] |= 1 << rotation
    return masks


def first_rotations(mask):
    return [r for r in range(mask.bit_length()) if (mask >> r) & 1][:ROT_ENTRIES]


# independent reference with galois polynomials


def remainder(value, poly):
    """R_P(v): v(x) * x^32 mod P(x)."""
    product = galois.Poly.Int(value) * X32 if value else galois.Poly.Zero()
    return int(product % galois.Poly.Int(poly))


def rotl(value, amount, width):
    amount %= width
    mask = (1 << width) - 1
    return ((value << amount) | (value >> (width - amount))) & mask if amount else value


def invertible_galois(poly, positions, k):
    mask = (1 << k) - 1
    matrix = np.zeros((k, k), dtype=np.uint8)
    for j, position in enumerate(positions):
        column = remainder(1 << position, poly) & mask
        for i in range(k):
            matrix[i, j] = (column >> i) & 1
    return int(np.linalg.matrix_rank(GF2(matrix))) == k


# polynomial choice


BATCH = 4096


def candidates(seed):
    """Candidate n is x^32 + 2m + 1 for the n-th draw m, in batches."""
    rng = np.random.default_rng(seed)
    first = 0
    while True:
        middle = rng.integers(0, 1 << (DEGREE - 1), size=BATCH).astype(np.uint64)
        yield first, (np.uint64(1 << DEGREE) | (middle << np.uint64(1)) | np.uint64(1))
        first += BATCH


def irreducible(poly):
    return galois.Poly.Int(poly).is_irreducible()


def search(stream, after, test):
    """First irreducible candidate past index after whose mask passes test."""
    for first, polys in stream:
        if first + len(polys) <= after + 1:
            continue
        masks = test(polys)
        for offset, mask in enumerate(masks):
            index = first + offset
            poly = int(polys[offset])
            if index > after and mask is not None and irreducible(poly):
                return index, poly, mask
    raise AssertionError("candidate stream ended")


def choose(profiles):
    sk_sizes = sorted({p["SK_SET_W"] for p in profiles.values()})
    bl_sizes = sorted({p["BL_SET_W"] for p in profiles.values() if p["BL_SETS"] > 1})
    field_sizes = sorted(
        {p["BM_IDX_W"] + extra for p in profiles.values() for extra in (0, ADMIT_BITS)}
    )
    all_keys = list(range(KEY_BITS))
    all_fields = list(range(FIELD_W))
    chosen = {}

    def passing(masks, minimum):
        return [mask if bin(mask).count("1") >= minimum else None for mask in masks]

    def sketch_test(polys):
        masks = permitted(polys, KEY_BITS, all_keys, sk_sizes, [key_positions], SKETCH_ROT_MIN)
        return passing(masks, SKETCH_ROT_MIN)

    # one stream, searched onward from each choice
    stream = candidates(SEED)
    index, poly, sk_mask = search(stream, -1, sketch_test)
    chosen["POLY_SK_SET"] = (index, poly)

    sk_rotations = [r for r in all_keys if (sk_mask >> r) & 1]

    def blacklist_test(polys):
        masks = permitted(polys, KEY_BITS, sk_rotations, bl_sizes, [key_positions], ROT_ENTRIES)
        return passing(masks, ROT_ENTRIES)

    stream = candidates(SEED)
    index, poly, key_mask = search(stream, index, blacklist_test)
    chosen["POLY_BL_SET"] = (index, poly)

    def field_test(polys):
        masks = permitted(
            polys,
            FIELD_W,
            all_fields,
            field_sizes,
            [address_positions, port_positions],
            ROT_ENTRIES,
        )
        return passing(masks, ROT_ENTRIES)

    stream = candidates(SEED)
    index, poly, field_mask = search(stream, index, field_test)
    chosen["POLY_BM_BIT"] = (index, poly)

    for name in ("POLY_FP", "POLY_FOLD_UPPER", "POLY_FOLD_LOWER"):
        stream = candidates(SEED)
        index, poly, _ = search(stream, index, lambda polys: [0] * len(polys))
        chosen[name] = (index, poly)

    sizes = {"sketch": sk_sizes, "blacklist": bl_sizes, "field": field_sizes}
    return chosen, key_mask, field_mask, sizes


# checks with galois


def verify(chosen, key_rot, field_rot, sizes):
    polys = [chosen[name][1] for name in POLY_NAMES]
    if len(set(polys)) != len(polys):
        fail("two roles share a polynomial")
    for name in POLY_NAMES:
        poly = galois.Poly.Int(chosen[name][1])
        if poly.degree != DEGREE or not poly.is_irreducible():
            fail(f"{name} = {chosen[name][1]:#x} is not an irreducible degree-32 polynomial")
    if len(key_rot) < ROT_ENTRIES or len(field_rot) < ROT_ENTRIES:
        fail("fewer than 16 permitted rotations")

    sk_poly = chosen["POLY_SK_SET"][1]
    bl_poly = chosen["POLY_BL_SET"][1]
    bm_poly = chosen["POLY_BM_BIT"][1]

    def key_passes(rotation):
        return all(
            invertible_galois(sk_poly, key_positions(rotation, k), k) for k in sizes["sketch"]
        ) and all(
            invertible_galois(bl_poly, key_positions(rotation, k), k) for k in sizes["blacklist"]
        )

    def field_passes(rotation):
        return all(
            invertible_galois(bm_poly, address_positions(rotation, k), k)
            and invertible_galois(bm_poly, port_positions(rotation, k), k)
            for k in sizes["field"]
        )

    # every listed rotation passes and every skipped one below the last fails
    tables = (("KEY_ROT", key_rot, key_passes), ("FIELD_ROT", field_rot, field_passes))
    for name, table, passes in tables:
        for rotation in range(table[-1] + 1):
            if passes(rotation) != (rotation in table):
                fail(f"{name} disagrees with galois at rotation {rotation}")


def sweep(bm_poly, field_rot, bm_idx_w):
    counts = []
    for salt_index in range(ROT_ENTRIES):
        salt = salt_index << 4
        seen = set()
        for offset in range(SWEEP_COUNT):
            field = (SWEEP_BASE + offset) << PORT_BITS
            salted = rotl(field, field_rot[salt_index], FIELD_W) ^ salt
            seen.add(remainder(salted, bm_poly) & ((1 << bm_idx_w) - 1))
        counts.append(len(seen))
    return counts


def admission_bits(bm_poly, field_rot, salt_index, field):
    salted = rotl(field, field_rot[salt_index], FIELD_W) ^ (salt_index << 4)
    return remainder(salted, bm_poly) & ((1 << ADMIT_BITS) - 1)


def admission_rank(bm_poly, field_rot):
    """Field rotations whose low ADMIT_BLOCK address or port bits do not reach every admission bit."""
    failing = []
    for rotation in field_rot:
        for positions in (address_positions, port_positions):
            matrix = np.zeros((ADMIT_BITS, ADMIT_BLOCK_BITS), dtype=np.uint8)
            for j, position in enumerate(positions(rotation, ADMIT_BLOCK_BITS)):
                column = remainder(1 << position, bm_poly)
                for i in range(ADMIT_BITS):
                    matrix[i, j] = (column >> i) & 1
            if int(np.linalg.matrix_rank(GF2(matrix))) != ADMIT_BITS:
                failing.append((rotation, positions.__name__))
    return failing


def admission(bm_poly, field_rot):
    """Admitted destinations in each aligned block of the address and port sweeps, per field
    rotation and key term."""
    block = 1 << ADMIT_BLOCK_BITS
    counts = []
    sweeps = (("address", SWEEP_BASE, PORT_BITS), ("port", 0, 0))
    for salt_index in range(ROT_ENTRIES):
        for name, base, shift in sweeps:
            bits = [
                admission_bits(bm_poly, field_rot, salt_index, (base + offset) << shift)
                for offset in range(SWEEP_COUNT)
            ]
            for key_term in range(1 << ADMIT_BITS):
                per_block = [
                    bits[first : first + block].count(key_term)
                    for first in range(0, SWEEP_COUNT, block)
                ]
                counts.append((salt_index, name, key_term, per_block))
    return counts


def first_admitted(chosen, key_rot, field_rot, salt_index):
    """First admitted destination of the address sweep for the example key, W = index << 4."""
    wsalt = salt_index << 4
    salted_key = rotl(EXAMPLE_KEY, key_rot[wsalt & 0xF], KEY_BITS) ^ wsalt
    key_term = remainder(salted_key, chosen["POLY_FP"][1]) >> (DEGREE - ADMIT_BITS)
    for offset in range(SWEEP_COUNT):
        field = (SWEEP_BASE + offset) << PORT_BITS
        if admission_bits(chosen["POLY_BM_BIT"][1], field_rot, salt_index, field) == key_term:
            return key_term, SWEEP_BASE + offset
    return key_term, None


def dotted(address):
    return ".".join(str((address >> shift) & 0xFF) for shift in (24, 16, 8, 0))


# package text


def package_text(chosen, key_rot, field_rot):
    lines = [
        "// generated by scripts/gen_hash_pkg.py, do not edit",
        "package shm_hash_pkg;",
        "",
        "  // generator polynomials, x^32 term implied",
    ]
    for name in POLY_NAMES:
        lines.append(f"  localparam logic [31:0] {name} = 32'h{chosen[name][1] & 0xFFFFFFFF:08x};")
    lines += [
        "",
        "  // permitted salt rotations",
        f"  localparam int ROT_ENTRIES = {ROT_ENTRIES};",
    ]
    for name, table in (("KEY_ROT", key_rot), ("FIELD_ROT", field_rot)):
        lines.append(f"  localparam int {name}[ROT_ENTRIES] = '{{")
        lines.append(",\n".join(f"      {rotation}" for rotation in table))
        lines.append("  };")
    lines += ["", "endpackage", ""]
    return "\n".join(lines)


# test vectors


def vectors(path, count, profile, chosen, key_rot, field_rot, seed):
    """One line per vector: inputs and the expected key, field and hash."""
    poly = {name: chosen[name][1] for name in POLY_NAMES}
    rng = np.random.default_rng(seed)
    ports = [6, 17, 132, 136, 1, 0, 58, 255]

    def bits(width):
        return int.from_bytes(rng.bytes((width + 7) // 8), "little") & ((1 << width) - 1)

    with open(path, "w") as out:
        for _ in range(count):
            src = bits(128)
            dst = bits(128)
            ipv4 = bits(1)
            dst_port = bits(16)
            protocol = ports[bits(3)] if bits(1) else bits(8)
            prefix24 = bits(1)
            fold128 = bits(1)
            field_mode = bits(2)
            wsalt = bits(SALT_W)
            bsalt = bits(SALT_W)

            if ipv4:
                if prefix24:
                    key = (0x0002 << 48) | (src & 0xFFFFFFFF) >> 8
                else:
                    key = (0x0001 << 48) | (src & 0xFFFFFFFF)
            elif fold128:
                key = (remainder(src, poly["POLY_FOLD_UPPER"]) << 32) | remainder(
                    src, poly["POLY_FOLD_LOWER"]
                )
            else:
                key = src >> 64

            address = dst & 0xFFFFFFFF if ipv4 else dst
            has_ports = protocol in (6, 17, 132, 136)
            if field_mode == 1:
                field = dst_port
                counted = int(has_ports)
            elif field_mode == 2:
                field = (address << PORT_BITS) | dst_port
                counted = int(has_ports)
            else:
                field = address << PORT_BITS
                counted = 1

            salted_key = rotl(key, key_rot[wsalt & 0xF], KEY_BITS) ^ wsalt
            sk_set = remainder(salted_key, poly["POLY_SK_SET"]) & ((1 << profile["SK_SET_W"]) - 1)
            fp = remainder(salted_key, poly["POLY_FP"])
            salted_field = rotl(field, field_rot[(wsalt >> 4) & 0xF], FIELD_W) ^ wsalt
            h = remainder(salted_field, poly["POLY_BM_BIT"])
            bm_idx_w = profile["BM_IDX_W"]
            bit_index = h & ((1 << bm_idx_w) - 1)
            admit = int(((h ^ (fp >> (DEGREE - ADMIT_BITS))) & ((1 << ADMIT_BITS) - 1)) == 0)
            blacklist_key = rotl(key, key_rot[bsalt & 0xF], KEY_BITS) ^ bsalt
            bl_set = remainder(blacklist_key, poly["POLY_BL_SET"])
            bl_set &= ((1 << profile["BL_SET_W"]) - 1) & (profile["BL_SETS"] - 1)

            out.write(
                f"{src:032x} {dst:032x} {ipv4:x} {dst_port:04x} {protocol:02x} "
                f"{prefix24:x} {fold128:x} {field_mode:x} {wsalt:016x} {bsalt:016x} "
                f"{key:016x} {field:036x} {counted:x} "
                f"{sk_set:04x} {fp:08x} {bit_index:02x} {admit:x} {bl_set:04x}\n"
            )


# volumetric meter

VOL_SEED = 72
VOL_KEY_W = 72
VOL_PREFIX_W = 64
VOL_V4_W = 32
VOL_V6_W = 64
V4_ALIGN_ROT = 32
CMS_ROWS = 4
VOL_EXAMPLES = (
    (0, 0, 32, 0xC0000201, 0),
    (0, 1, 24, 0xC6336407, 0x0123_4567_89AB_CDEF),
    (1, 0, 48, 0x2001_0DB8_0000_0001, 0xFEDC_BA98_7654_3210),
)


def read_vol_profiles(path):
    text = path.read_text()
    match = re.search(
        r"`ifdef SHM_VOL_SIZE_FORMAL(.*?)`elsif SHM_VOL_SIZE_LAYOUT(.*?)`else(.*?)`endif",
        text,
        re.S,
    )
    if not match:
        fail(f"size profile block not found in {path.name}")
    profiles = {}
    for name, body in zip(("formal", "layout", "full"), match.groups()):
        values = {}
        for field in ("CMS_DEPTH", "POL_SETS"):
            found = re.search(rf"localparam int {field} = (\d+);", body)
            if not found:
                fail(f"{field} missing from the {name} profile in {path.name}")
            values[field] = int(found.group(1))
        profiles[name] = {
            "CMS_DEPTH": values["CMS_DEPTH"],
            "POL_SETS": values["POL_SETS"],
            "CMS_IDX_W": clog2(values["CMS_DEPTH"]),
            "POL_SET_W": clog2(values["POL_SETS"]),
        }
    return profiles


def vol_sizes(profiles):
    rows = sorted({p["CMS_IDX_W"] for p in profiles.values()}, reverse=True)
    pol = sorted({p["POL_SET_W"] for p in profiles.values() if p["POL_SETS"] > 1}, reverse=True)
    return rows, pol


def vol_window(rotation, k):
    """Salted positions of the top k prefix bits, the same for both families once aligned."""
    return [(VOL_V6_W - 1 - i + rotation) % VOL_KEY_W for i in range(k)]


def vol_masks(polys, sizes):
    """Per candidate and rotation, whether the top k prefix bits reach k independent index bits."""
    cols = columns(polys, VOL_KEY_W)
    ok = np.ones((len(polys), VOL_KEY_W), dtype=bool)
    for rotation in range(VOL_KEY_W):
        for k in sizes:
            window = cols[:, vol_window(rotation, k)] & np.uint32((1 << k) - 1)
            ok[:, rotation] &= independent(window, k)
    return ok


def vol_key(ipv6, direction, length, address):
    """72-bit key: tag {family, direction, length - 1} over the masked prefix."""
    width = VOL_V6_W if ipv6 else VOL_V4_W
    prefix = address & (((1 << length) - 1) << (width - length))
    tag = ipv6 << 7 | direction << 6 | (length - 1)
    return tag << VOL_PREFIX_W | prefix


def vol_aligned(key):
    return key if key >> (VOL_KEY_W - 1) else rotl(key, V4_ALIGN_ROT, VOL_KEY_W)


def vol_index(key, salt, rotation, poly, width):
    salted = rotl(vol_aligned(key), rotation, VOL_KEY_W) ^ salt
    return remainder(salted, poly) & ((1 << width) - 1)


def prefix_matrix(poly, rotation, ipv6, direction, k):
    """Change of the index when one prefix bit flips, top bit first. The tag and the salt
    cancel in the difference, so one matrix serves every prefix length of the family."""
    width = VOL_V6_W if ipv6 else VOL_V4_W
    base = vol_key(ipv6, direction, width, 0)
    origin = vol_index(base, 0, rotation, poly, k)
    matrix = np.zeros((k, width), dtype=np.uint8)
    for j in range(width):
        column = vol_index(base ^ (1 << (width - 1 - j)), 0, rotation, poly, k) ^ origin
        for i in range(k):
            matrix[i, j] = (column >> i) & 1
    return matrix


def full_rank_every_length(matrix):
    """Rank of the first L columns is min(L, k) for every prefix length L."""
    k, width = matrix.shape
    reduced = np.asarray(GF2(matrix).row_reduce())
    pivots = [int(np.flatnonzero(row)[0]) for row in reduced if row.any()]
    return all(sum(pivot < length for pivot in pivots) == min(length, k) for length in range(1, width + 1))


def vol_rotation_passes(poly, rotation, sizes):
    for ipv6 in (0, 1):
        for direction in (0, 1):
            for k in sizes:
                if not full_rank_every_length(prefix_matrix(poly, rotation, ipv6, direction, k)):
                    return False
    return True


def stacked_rank(row_polys, tables, salt_index, direction, width):
    """Rank of the four stacked row indexes over the bits of an IPv4 /32 key."""
    salt = salt_index
    base = vol_key(0, direction, VOL_V4_W, 0)
    matrix = np.zeros((CMS_ROWS * width, VOL_V4_W), dtype=np.uint8)
    for row, (poly, table) in enumerate(zip(row_polys, tables)):
        rotation = table[salt_index]
        origin = vol_index(base, salt, rotation, poly, width)
        for j in range(VOL_V4_W):
            column = vol_index(base ^ (1 << j), salt, rotation, poly, width) ^ origin
            for i in range(width):
                matrix[row * width + i, j] = (column >> i) & 1
    return int(np.linalg.matrix_rank(GF2(matrix)))


def stacked_injective(row_polys, tables, width):
    return all(
        stacked_rank(row_polys, tables, salt_index, direction, width) == VOL_V4_W
        for salt_index in range(ROT_ENTRIES)
        for direction in (0, 1)
    )


def scan_polys():
    """Generators of the scan detector, as committed."""
    return {int(value, 16) | 1 << DEGREE for value in re.findall(r"32'h([0-9a-f]{8})", PKG_OUT.read_text())}


def vol_choose(profiles, excluded):
    """Rows take the first irreducible candidates with 16 permitted rotations each, the last
    row also keeping the stacked indexes injective; the policer set takes the next one."""
    row_sizes, pol_sizes = vol_sizes(profiles)
    full_width = profiles["full"]["CMS_IDX_W"]
    rows = []
    for first, polys in candidates(VOL_SEED):
        row_ok = vol_masks(polys, row_sizes)
        pol_ok = vol_masks(polys, pol_sizes)
        for offset in range(len(polys)):
            index = first + offset
            poly = int(polys[offset])
            if poly in excluded or any(poly == row[1] for row in rows):
                continue
            mask = row_ok[offset] if len(rows) < CMS_ROWS else pol_ok[offset]
            if mask.sum() < ROT_ENTRIES or not irreducible(poly):
                continue
            table = [int(r) for r in np.flatnonzero(mask)[:ROT_ENTRIES]]
            if len(rows) < CMS_ROWS - 1:
                rows.append((index, poly, table))
            elif len(rows) == CMS_ROWS - 1:
                polys_so_far = [row[1] for row in rows] + [poly]
                tables_so_far = [row[2] for row in rows] + [table]
                if stacked_injective(polys_so_far, tables_so_far, full_width):
                    rows.append((index, poly, table))
            else:
                return rows, (index, poly, table)
    raise AssertionError("candidate stream ended")


def vol_verify(profiles, rows, pol, excluded):
    row_sizes, pol_sizes = vol_sizes(profiles)
    polys = [row[1] for row in rows] + [pol[1]]
    if len(set(polys)) != len(polys) or set(polys) & excluded:
        fail("a meter generator repeats another generator")
    for poly in polys:
        shape = galois.Poly.Int(poly)
        if shape.degree != DEGREE or not shape.is_irreducible():
            fail(f"{poly:#x} is not an irreducible degree-32 polynomial")

    roles = [(f"ROW_ROT[{r}]", row[1], row[2], row_sizes) for r, row in enumerate(rows)]
    roles.append(("POL_ROT", pol[1], pol[2], pol_sizes))
    common = set(range(VOL_KEY_W))
    for name, poly, table, sizes in roles:
        if len(table) != ROT_ENTRIES:
            fail(f"{name} has {len(table)} entries")
        passing = [r for r in range(VOL_KEY_W) if vol_rotation_passes(poly, r, sizes)]
        if table != passing[:ROT_ENTRIES]:
            fail(f"{name} disagrees with galois: permitted {passing}")
        if name != "POL_ROT":
            common &= set(passing)
        failing = [r for r in range(table[-1]) if r not in table]
        # unaligned, the ipv4 window of rotation r is the aligned window of r - 32
        unaligned = [r for r in passing if (r - V4_ALIGN_ROT) % VOL_KEY_W in passing]
        print(
            f"{name}: {len(passing)} of {VOL_KEY_W} rotations pass at index widths {sizes} "
            f"({len(unaligned)} without the IPv4 alignment), failing below the last entry: {failing}"
        )
    print(f"rotations permitted for all four rows: {sorted(common)}")

    full_width = profiles["full"]["CMS_IDX_W"]
    row_polys = [row[1] for row in rows]
    tables = [row[2] for row in rows]
    if not stacked_injective(row_polys, tables, full_width):
        fail("the stacked row indexes are not injective on IPv4 /32 keys")
    print(
        f"stacked row indexes: rank {VOL_V4_W} of {CMS_ROWS * full_width} x {VOL_V4_W} on IPv4 /32 keys, "
        f"every salt index and direction"
    )
    for name, width in (("layout", profiles["layout"]["CMS_IDX_W"]), ("formal", profiles["formal"]["CMS_IDX_W"])):
        ranks = sorted(
            {
                stacked_rank(row_polys, tables, s, direction, width)
                for s in range(ROT_ENTRIES)
                for direction in (0, 1)
            }
        )
        print(f"stacked row indexes at the {name} size ({CMS_ROWS * width} bits): ranks {ranks}")


def vol_package_text(rows, pol):
    lines = [
        "// generated by scripts/gen_hash_pkg.py, do not edit",
        "package shm_vol_hash_pkg;",
        "",
        "  // generator polynomials, x^32 term implied",
        f"  localparam logic [31:0] POLY_ROW[{CMS_ROWS}] = '{{"
        + ", ".join(f"32'h{row[1] & 0xFFFFFFFF:08x}" for row in rows)
        + "};",
        f"  localparam logic [31:0] POLY_POL_SET = 32'h{pol[1] & 0xFFFFFFFF:08x};",
        "",
        "  // ipv4 keys are turned so that the address takes the place of an ipv6 /64 prefix",
        f"  localparam int V4_ALIGN_ROT = {V4_ALIGN_ROT};",
        "",
        "  // permitted salt rotations",
        f"  localparam int ROT_ENTRIES = {ROT_ENTRIES};",
        f"  localparam int ROW_ROT[{CMS_ROWS}][ROT_ENTRIES] = '{{",
        ",\n".join("      '{" + ", ".join(str(r) for r in row[2]) + "}" for row in rows),
        "  };",
        "  localparam int POL_ROT[ROT_ENTRIES] = '{",
        ",\n".join(f"      {r}" for r in pol[2]),
        "  };",
        "",
        "endpackage",
        "",
    ]
    return "\n".join(lines)


def vol_examples(profiles, rows, pol):
    full = profiles["full"]
    for ipv6, direction, length, address, salt in VOL_EXAMPLES:
        key = vol_key(ipv6, direction, length, address)
        indexes = [
            vol_index(key, salt, row[2][salt & 0xF], row[1], full["CMS_IDX_W"]) for row in rows
        ]
        pol_set = vol_index(key, salt, pol[2][salt & 0xF], pol[1], full["POL_SET_W"])
        print(
            f"example key {key:#020x} salt {salt:#018x}: rows "
            + " ".join(f"{index:#05x}" for index in indexes)
            + f", policer set {pol_set:#04x}"
        )


def meter_block():
    profiles = read_vol_profiles(VOL_PKG_IN)
    excluded = scan_polys()
    rows, pol = vol_choose(profiles, excluded)
    print(f"meter seed {VOL_SEED}")
    for r, (index, poly, table) in enumerate(rows):
        print(f"P{r + 1} POLY_ROW[{r}]     {poly:#011x}  candidate {index}  rotations {table}")
    print(f"P5 POLY_POL_SET    {pol[1]:#011x}  candidate {pol[0]}  rotations {pol[2]}")
    vol_verify(profiles, rows, pol, excluded)
    vol_examples(profiles, rows, pol)
    return vol_package_text(rows, pol)


def scan_block(args):
    profiles = read_profiles(PKG_IN)
    chosen, key_mask, field_mask, sizes = choose(profiles)
    key_rot = first_rotations(key_mask)
    field_rot = first_rotations(field_mask)
    verify(chosen, key_rot, field_rot, sizes)

    print(f"seed {SEED}")
    for number, name in enumerate(POLY_NAMES, 1):
        index, poly = chosen[name]
        print(f"P{number} {name:16s} {poly:#011x}  candidate {index}")
    print(f"key rotations permitted {bin(key_mask).count('1')} of {KEY_BITS}: {key_rot}")
    print(f"field rotations permitted {bin(field_mask).count('1')} of {FIELD_W}: {field_rot}")

    full = profiles["full"]
    counts = sweep(chosen["POLY_BM_BIT"][1], field_rot, full["BM_IDX_W"])
    print(f"sweep of {SWEEP_COUNT} destinations, distinct bits per field rotation: {counts}")
    if any(count != SWEEP_COUNT for count in counts):
        fail("a field rotation leaves bitmap bits unreached by the sweep")

    # admission, one destination in eight for every key term
    bm_poly = chosen["POLY_BM_BIT"][1]
    failing = admission_rank(bm_poly, field_rot)
    if failing:
        fail(f"field rotations without full admission rank: {failing}")
    print(f"admission rank {ADMIT_BITS} over the low {ADMIT_BLOCK_BITS} address and port bits, every rotation")
    per_block = 1 << (ADMIT_BLOCK_BITS - ADMIT_BITS)
    results = admission(bm_poly, field_rot)
    for salt_index, name, key_term, counts in results:
        if any(count != per_block for count in counts):
            fail(
                f"{name} sweep admits {counts} per block at W[7:4] = {salt_index}, "
                f"key term {key_term}"
            )
    print(
        f"admission sweeps: {per_block} of every aligned {1 << ADMIT_BLOCK_BITS}, "
        f"{SWEEP_COUNT >> ADMIT_BITS} of {SWEEP_COUNT}, in each of {len(results)} "
        "rotation, sweep and key term cases"
    )
    for salt_index in range(ROT_ENTRIES):
        key_term, first = first_admitted(chosen, key_rot, field_rot, salt_index)
        if first is None:
            fail(f"the example key admits nothing at W[7:4] = {salt_index}")
        print(f"example key, W[7:4] = {salt_index}: key term {key_term}, first admitted {dotted(first)}")

    if args.vectors:
        vectors(
            args.vectors,
            args.count,
            profiles[args.profile],
            chosen,
            key_rot,
            field_rot,
            args.vector_seed,
        )
        print(f"wrote {args.count} {args.profile} vectors to {args.vectors}")

    return package_text(chosen, key_rot, field_rot)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--block", choices=("all", "scan", "meter"), default="all")
    parser.add_argument("--check", action="store_true", help="compare with the packages in rtl/, write nothing")
    parser.add_argument("--out", type=pathlib.Path, default=PKG_OUT)
    parser.add_argument("--vol-out", type=pathlib.Path, default=VOL_PKG_OUT)
    parser.add_argument("--vectors", type=pathlib.Path, help="write random scan detector test vectors here")
    parser.add_argument("--count", type=int, default=2000)
    parser.add_argument("--profile", choices=("full", "layout", "formal"), default="full")
    parser.add_argument("--vector-seed", type=int, default=1)
    args = parser.parse_args()

    outputs = []
    if args.block in ("all", "scan"):
        outputs.append((args.out, scan_block(args)))
    if args.block in ("all", "meter"):
        outputs.append((args.vol_out, meter_block()))

    for path, text in outputs:
        if args.check:
            if not path.exists() or path.read_text() != text:
                fail(f"{path} differs from the generator output")
            print(f"{path} matches")
        else:
            path.write_text(text)
            print(f"wrote {path}")


if __name__ == "__main__":
    main()
