#!/usr/bin/env python3
import argparse
import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import galois  # noqa: E402

from vol_hash import Hasher, HASH_PKG, load_package, rotl  # noqa: E402
from vol_params import PROFILES  # noqa: E402
from vol_stim import make_desc  # noqa: E402


# examples of the meter's hashes document: key, salt (window and policer), row indexes, policer set
EXAMPLES = (
    (0x1F_0000_0000_C000_0201, 0, (0x510, 0xD54, 0x198, 0xD04), 0xB6),
    (0x57_0000_0000_C633_6400, 0x0123_4567_89AB_CDEF, (0xEB4, 0xB95, 0xF11, 0x75D), 0x60),
    (0xAF_2001_0DB8_0000_0000, 0xFEDC_BA98_7654_3210, (0xA21, 0x4E8, 0xE7B, 0x639), 0x85),
)


class SelfCheckError(Exception):
    pass


def expect(condition, message):
    if not condition:
        raise SelfCheckError(message)


def galois_remainder(value, poly):
    return int(galois.Poly.Int(value << 32) % galois.Poly.Int(poly))


def reference_key(desc, direction, v4_len, v6_len):
    """The key written out field by field, to check the model's masks."""
    addr = (desc >> (128 if direction else 0)) & ((1 << 128) - 1)
    if (desc >> 256) & 1:
        bits = format(addr & 0xFFFFFFFF, "032b")[:v4_len].ljust(32, "0")
        return (direction << 6 | (v4_len - 1)) << 64 | int(bits, 2)
    bits = format(addr >> 64, "064b")[:v6_len].ljust(64, "0")
    return (1 << 7 | direction << 6 | (v6_len - 1)) << 64 | int(bits, 2)


def run(vectors=400, quiet=False, seed=7, path=HASH_PKG):
    say = (lambda text: None) if quiet else print
    rng = random.Random(seed)
    package = load_package(path)
    polys = package["rows"] + [package["pol"]]

    # generators
    expect(len(set(polys)) == len(polys), "two generator polynomials are equal")
    for index, poly in enumerate(polys):
        expect(poly.bit_length() == 33, f"generator {index} = {poly:#x} is not of degree 32")
        expect(galois.Poly.Int(poly).is_irreducible(), f"generator {index} = {poly:#x} is not irreducible")
    for table in package["row_rot"] + [package["pol_rot"]]:
        expect(all(0 <= amount < 72 for amount in table), "a rotation table holds a rotation outside 0 to 71")
    say(f"irreducible: {len(polys)} generators")

    # examples of the hashes document, against the committed package only
    if path == HASH_PKG:
        hasher = Hasher(PROFILES["full"], package)
        for key, salt, rows, pol_set in EXAMPLES:
            expect(hasher.row_indexes(key, salt) == rows, f"row indexes of example key {key:#x} differ")
            expect(hasher.pol_set(key, salt) == pol_set, f"policer set of example key {key:#x} differs")
        say(f"examples: {len(EXAMPLES)} keys agree with the hashes document")

    # every remainder and salted index against galois division
    for prof in PROFILES.values():
        hasher = Hasher(prof, package)
        for _ in range(vectors):
            key = rng.getrandbits(72)
            wsalt = rng.getrandbits(64)
            psalt = rng.getrandbits(64)
            aligned = key if key >> 71 else rotl(key, package["v4_align"], 72)
            for row, poly in enumerate(package["rows"]):
                salted = rotl(aligned, package["row_rot"][row][wsalt & 0xF], 72) ^ wsalt
                reference = galois_remainder(salted, poly)
                expect(hasher.row_remainders(key, wsalt)[row] == reference,
                       f"row {row} remainder of key {key:#x} salt {wsalt:#x} differs from galois")
                expect(hasher.row_indexes(key, wsalt)[row] == reference % prof.cms_depth,
                       f"row {row} index of key {key:#x} differs from galois at size {prof.name}")
            salted = rotl(aligned, package["pol_rot"][psalt & 0xF], 72) ^ psalt
            reference = galois_remainder(salted, package["pol"]) % prof.pol_sets
            expect(hasher.pol_set(key, psalt) == reference, f"policer set of key {key:#x} differs from galois")
        say(f"{prof.name}: {vectors} keys hashed as galois divides them")

    # keys of every prefix length against the field-by-field reference
    for _ in range(vectors):
        ipv4 = rng.random() < 0.5
        desc = make_desc(rng.getrandbits(128), rng.getrandbits(128), ipv4, junk=rng.getrandbits(136))
        direction = rng.getrandbits(1)
        v4_len = rng.randint(1, 32)
        v6_len = rng.randint(1, 64)
        expect(Hasher.key(desc, direction, v4_len, v6_len) == reference_key(desc, direction, v4_len, v6_len),
               f"key of {desc:#x} differs from the reference")
    say(f"keys: {vectors} descriptors agree")


def main():
    parser = argparse.ArgumentParser(description="check the meter's hash package and the model's hashes with galois")
    parser.add_argument("--vectors", type=int, default=400)
    parser.add_argument("--package", default=HASH_PKG)
    args = parser.parse_args()
    try:
        run(args.vectors, path=args.package)
    except SelfCheckError as error:
        print(f"self-check failed: {error}")
        return 1
    print("self-check passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
