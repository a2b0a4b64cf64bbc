#!/usr/bin/env python3
import argparse
import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import galois  # noqa: E402

from gf2 import Remainder, remainders_by_matrix  # noqa: E402
from shm_hash import Hasher, POLYS, KEY_ROT, FIELD_ROT, rotl  # noqa: E402
from shm_params import PROFILES  # noqa: E402
from stimfile import make_desc  # noqa: E402

INPUT_BITS = {"P1": 64, "P2": 64, "P3": 144, "P4": 64, "P5": 128, "P6": 128}

# examples of the Hashes document: key, field, window salt, blacklist salt, set, fingerprint, h, blacklist set,
# admission
EXAMPLES = (
    (0x0001_0000_C000_0201, 0xC633_6407_0000, 0, 0, 0x4CC, 0xAA81_D982, 0x0320_2491, 0x32A, False),
    (0x0001_0000_C000_0201, 0xC633_6407_0000, 0x0123_4567_89AB_CDEF, 0xFEDC_BA98_7654_3210,
     0xBF9, 0xB3B8_ADF2, 0xA170_767D, 0x34E, True),
    (0x8FC3_8C25_46FB_1EE3, 0x2001_0DB8_0000_0000_0000_0000_0000_0002_01BB, 0x0123_4567_89AB_CDEF,
     0xFEDC_BA98_7654_3210, 0x98A, 0x654A_9993, 0x165F_7DD0, 0x249, False),
)


class SelfCheckError(Exception):
    pass


def expect(condition, message):
    if not condition:
        raise SelfCheckError(message)


def galois_remainder(value, poly):
    return int(galois.Poly.Int(value << 32) % galois.Poly.Int(poly))


def galois_salted(key, salt, poly):
    return galois_remainder(rotl(key, KEY_ROT[salt & 0xF], 64) ^ salt, poly)


def run(vectors=2000, quiet=False, seed=2024):
    say = (lambda text: None) if quiet else print
    rng = random.Random(seed)
    hasher = Hasher(PROFILES["full"])

    # generators
    values = list(POLYS.values())
    expect(len(set(values)) == len(values), "two generator polynomials are equal")
    for name, poly in POLYS.items():
        expect(poly.bit_length() == 33, f"{name} is not of degree 32")
        expect(galois.Poly.Int(poly).is_irreducible(), f"{name} = {poly:#x} is not irreducible")
    say(f"irreducible: {', '.join(POLYS)}")

    # every remainder against galois division and the numpy bit matrix
    for name, poly in POLYS.items():
        width = INPUT_BITS[name]
        inputs = [rng.getrandbits(width) for _ in range(vectors)]
        inputs += [0, 1, (1 << width) - 1, 1 << (width - 1)]
        ours = [hasher.rem(name, value) for value in inputs]
        theirs = [galois_remainder(value, poly) for value in inputs]
        for value, mine, reference in zip(inputs, ours, theirs):
            expect(mine == reference, f"{name}: remainder of {value:#x} is {mine:#x}, galois gives {reference:#x}")
        matrix = Remainder(poly, width + 32).matrix()[:, 32:]
        by_matrix = remainders_by_matrix(matrix, inputs[:256])
        expect(by_matrix == ours[:256], f"{name}: bit matrix disagrees with the table remainder")
        say(f"{name}: {len(inputs)} remainders agree with galois")

    # salted chains of every profile against galois
    for prof in PROFILES.values():
        local = Hasher(prof)
        for _ in range(max(50, vectors // 20)):
            key = rng.getrandbits(64)
            wsalt = rng.getrandbits(64)
            bsalt = rng.getrandbits(64)
            field = rng.getrandbits(144)
            sk_set, fp = local.sketch_index(key, wsalt)
            expect(sk_set == galois_salted(key, wsalt, POLYS["P1"]) % prof.sk_sets, "sketch set chain")
            expect(fp == galois_salted(key, wsalt, POLYS["P2"]), "fingerprint chain")
            h = galois_remainder(rotl(field, FIELD_ROT[(wsalt >> 4) & 0xF], 144) ^ wsalt, POLYS["P3"])
            expect(local.bit_hash(field, wsalt) == h, "bit hash chain")
            bl_set = 0 if prof.bl_sets == 1 else galois_salted(key, bsalt, POLYS["P4"]) % prof.bl_sets
            expect(local.blacklist_index(key, bsalt) == bl_set, "blacklist set chain")
        say(f"{prof.name}: salted chains agree with galois")

    # fold key
    for _ in range(max(50, vectors // 20)):
        src = rng.getrandbits(128)
        desc = make_desc(src, 0, False)
        fold = galois_remainder(src, POLYS["P5"]) << 32 | galois_remainder(src, POLYS["P6"])
        expect(hasher.key(desc, 0, 1) == fold, "IPv6 fold key")

    # key and other key of every family and mode, and the other key's blacklist set
    for prof in PROFILES.values():
        local = Hasher(prof)
        for _ in range(max(50, vectors // 20)):
            ipv4 = rng.random() < 0.5
            src = rng.getrandbits(128)
            desc = make_desc(src, rng.getrandbits(128), ipv4, junk=rng.getrandbits(136))
            if ipv4:
                addr = src & 0xFFFFFFFF
                keys = (0x0001 << 48 | addr, 0x0002 << 48 | addr >> 8)
            else:
                keys = (src >> 64, galois_remainder(src, POLYS["P5"]) << 32 | galois_remainder(src, POLYS["P6"]))
            bsalt = rng.getrandbits(64)
            for mode in (0, 1):
                v4_prefix24, v6_fold128 = (mode, rng.getrandbits(1)) if ipv4 else (rng.getrandbits(1), mode)
                expect(local.key(desc, v4_prefix24, v6_fold128) == keys[mode], "key by mode")
                other = local.other_key(desc, v4_prefix24, v6_fold128)
                expect(other == keys[1 - mode], "other key by mode")
                other_set = galois_salted(keys[1 - mode], bsalt, POLYS["P4"]) % prof.bl_sets
                expect(local.blacklist_index(other, bsalt) == other_set, "blacklist set of the other key")
        say(f"{prof.name}: keys, other keys and their blacklist sets agree with galois")

    # worked examples
    for key, field, wsalt, bsalt, sk_set, fp, h, bl_set, admit in EXAMPLES:
        expect(hasher.sketch_index(key, wsalt) == (sk_set, fp), f"example key {key:#x}: set or fingerprint")
        expect(hasher.bit_hash(field, wsalt) == h, f"example key {key:#x}: bit hash")
        expect(hasher.admitted(h, fp) == admit, f"example key {key:#x}: admission")
        expect(hasher.blacklist_index(key, bsalt) == bl_set, f"example key {key:#x}: blacklist set")
    v4 = make_desc(0xC0000201, 0xC6336407, True)
    expect(hasher.key(v4, 0, 0) == EXAMPLES[0][0], "example IPv4 key")
    expect(hasher.field(v4, 0) == EXAMPLES[0][1], "example IPv4 field")
    v6 = make_desc(0x20010DB8 << 96 | 1, 0x20010DB8 << 96 | 2, False, dst_port=443)
    expect(hasher.key(v6, 0, 1) == EXAMPLES[2][0], "example IPv6 fold key")
    expect(hasher.field(v6, 2) == EXAMPLES[2][1], "example IPv6 pair field")
    say("worked examples agree")

    # sweep of 10.0.0.0 to 10.0.0.127 reaches every bit under every field rotation
    for index in range(16):
        bits = {hasher.bit_index(make_desc(0, 0x0A000000 + low, True), 0, index << 4, 0)[0] for low in range(128)}
        expect(len(bits) == 128, f"sweep under W[7:4] = {index} sets {len(bits)} bits")
    say("sweep reaches 128 bits under every field rotation")

    # admission from galois remainders, and two in every aligned block of 16 under every field rotation
    for prof in PROFILES.values():
        local = Hasher(prof)
        for _ in range(max(50, vectors // 20)):
            key = rng.getrandbits(64)
            wsalt = rng.getrandbits(64)
            desc = make_desc(rng.getrandbits(32), rng.getrandbits(32), True, dst_port=rng.getrandbits(16))
            fp = galois_salted(key, wsalt, POLYS["P2"])
            h = galois_remainder(rotl(local.field(desc, 2), FIELD_ROT[(wsalt >> 4) & 0xF], 144) ^ wsalt, POLYS["P3"])
            expected = (h & 7) == fp >> 29
            expect(local.bit_index(desc, 2, wsalt, fp) == (h & (prof.bm_bits - 1), expected), "admission chain")
    for index in range(16):
        for mode in (0, 1):
            key = rng.getrandbits(64)
            wsalt = index << 4 | rng.getrandbits(64) & ~0xF0
            fp = hasher.sketch_index(key, wsalt)[1]
            base = rng.getrandbits(16) & ~0x7F
            if mode:
                sweep = [make_desc(0, 0x0A000001, True, dst_port=base + low) for low in range(128)]
            else:
                sweep = [make_desc(0, 0x0A000000 + low, True) for low in range(128)]
            admitted = [hasher.bit_index(desc, mode, wsalt, fp)[1] for desc in sweep]
            for block in range(0, 128, 16):
                count = sum(admitted[block:block + 16])
                expect(count == 2, f"aligned block of 16 in field mode {mode} under W[7:4] = {index} admits {count}")
    say("admission agrees with galois, every aligned block of 16 admits 2 under every field rotation")
    return True


def main():
    parser = argparse.ArgumentParser(description="hash self-check of the model against galois")
    parser.add_argument("--vectors", type=int, default=3000)
    args = parser.parse_args()
    try:
        run(args.vectors)
    except SelfCheckError as error:
        print(f"self-check FAILED: {error}")
        return 1
    print("self-check passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
