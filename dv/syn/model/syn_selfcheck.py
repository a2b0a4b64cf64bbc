#!/usr/bin/env python3
import argparse
import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import numpy as np  # noqa: E402

import syn_sip  # noqa: E402

# SipHash-2-4 with key 00 01 .. 0f and message 00 01 .. n-1 for n = 0 to 63, as the output bytes,
# published by the authors of "SipHash: a fast short-input PRF" (Aumasson and Bernstein) with their
# reference implementation
VECTORS = (
    "310e0edd47db6f72", "fd67dc93c539f874", "5a4fa9d909806c0d", "2d7efbd796666785",
    "b7877127e09427cf", "8da699cd64557618", "cee3fe586e46c9cb", "37d1018bf50002ab",
    "6224939a79f5f593", "b0e4a90bdf82009e", "f3b9dd94c5bb5d7a", "a7ad6b22462fb3f4",
    "fbe50e86bc8f1e75", "903d84c02756ea14", "eef27a8e90ca23f7", "e545be4961ca29a1",
    "db9bc2577fcc2a3f", "9447be2cf5e99a69", "9cd38d96f0b3c14b", "bd6179a71dc96dbb",
    "98eea21af25cd6be", "c7673b2eb0cbf2d0", "883ea3e395675393", "c8ce5ccd8c030ca8",
    "94af49f6c650adb8", "eab8858ade92e1bc", "f315bb5bb835d817", "adcf6b0763612e2f",
    "a5c91da7acaa4dde", "716595876650a2a6", "28ef495c53a387ad", "42c341d8fa92d832",
    "ce7cf2722f512771", "e37859f94623f3a7", "381205bb1ab0e012", "ae97a10fd434e015",
    "b4a31508beff4d31", "81396229f0907902", "4d0cf49ee5d4dcca", "5c73336a76d8bf9a",
    "d0a704536ba93e0e", "925958fcd6420cad", "a915c29bc8067318", "952b79f3bc0aa6d4",
    "f21df2e41d4535f9", "87577519048f53a9", "10a56cf5dfcd9adb", "eb75095ccd986cd0",
    "51a9cb9ecba312e6", "96afadfc2ce666c7", "72fe52975a4364ee", "5a1645b276d592a1",
    "b274cb8ebf87870a", "6f9bb4203de7b381", "eaecb2a30b22a87f", "9924a43cc1315724",
    "bd838d3aafbf8db7", "0b1a2a3265d51aea", "135079a3231ce660", "932b2846e4d70666",
    "e1915f5cb1eca46c", "f325965ca16d629f", "575ff28e60381be5", "724506eb4c328a95",
)

# the one vector printed in the paper's appendix: 15-byte message 00 .. 0e
PAPER_APPENDIX = (15, 0xA129CA6149BE45E5)


class SelfCheckError(Exception):
    pass


def expect(condition, message):
    if not condition:
        raise SelfCheckError(message)


def check_published(say):
    key = int.from_bytes(bytes(range(16)), "little")
    for length, text in enumerate(VECTORS):
        got = syn_sip.siphash24(key, bytes(range(length)))
        expect(got.to_bytes(8, "little").hex() == text,
               f"SipHash of {length} bytes: model {got:016x}, published {text}")
    length, value = PAPER_APPENDIX
    expect(syn_sip.siphash24(key, bytes(range(length))) == value, "SipHash of the appendix example")
    say(f"published vectors: {len(VECTORS) + 1} match")


def check_package(rng, count, say):
    try:
        import siphash24
    except ImportError as error:
        raise SelfCheckError(f"the siphash24 package is missing: {error}") from error
    lengths = [36, 45] + list(range(64))
    for index in range(count):
        key = rng.getrandbits(128)
        length = lengths[index % len(lengths)] if index < 2 * len(lengths) else rng.randrange(0, 80)
        message = rng.randbytes(length)
        ours = syn_sip.siphash24(key, message)
        # the package returns a signed integer
        theirs = siphash24.siphash24(message, key=key.to_bytes(16, "little")).intdigest() & syn_sip.M64
        expect(ours == theirs, f"SipHash of {message.hex()} under {key:032x}: model {ours:016x}, "
               f"siphash24 package {theirs:016x}")
    say(f"siphash24 package: {count} random messages match")


def random_tuple(rng):
    if rng.random() < 0.5:
        client = 0xFFFF << 32 | rng.getrandbits(32)
        server = 0xFFFF << 32 | rng.getrandbits(32)
    else:
        client = rng.getrandbits(128)
        server = rng.getrandbits(128)
    return client, server, rng.getrandbits(16), rng.getrandbits(16)


def check_layouts(rng, count, say):
    tup = (0x20010DB8 << 96 | 1, 0xFFFF_C0A8_0001, 40000, 443)
    message = syn_sip.mac_message(tup, 0x01020304, 0xA5, 0xDEADBEEF)
    expect(len(syn_sip.flow_message(tup)) == syn_sip.FLOW_BYTES, "flow message length")
    expect(len(message) == syn_sip.MAC_BYTES, "MAC message length")
    expect(message[0] == 0x20 and message[1] == 0x01 and message[31] == 0x01, "address byte order")
    expect(message[32:36] == bytes([0x9C, 0x40, 0x01, 0xBB]), "port byte order")
    expect(message[36:] == bytes([1, 2, 3, 4, 0xA5, 0xDE, 0xAD, 0xBE, 0xEF]), "isn, option and slot bytes")
    words = syn_sip.sip_msg(tup, 0x01020304, 0xA5, 0xDEADBEEF)
    expect(words["m4_flow"] >> 56 == 36 and words["m5_mac"] >> 56 == 45, "length byte of the last word")

    # both hashes from the shared state, as the engine branches after four words
    key = rng.getrandbits(128)
    tuples = [random_tuple(rng) for _ in range(count)]
    flow_words = np.array([syn_sip.message_words(syn_sip.flow_message(t)) for t in tuples], dtype=np.uint64)
    batch = syn_sip.siphash24_batch(key, flow_words)
    for index, tup in enumerate(tuples):
        words = syn_sip.sip_msg(tup, index * 7919, index & 0xFF, index * 104729)
        state = syn_sip.initial_state(key)
        for name in ("m0", "m1", "m2", "m3"):
            state = syn_sip.compress(state, words[name])
        flow = syn_sip.finalize(syn_sip.compress(state, words["m4_flow"]))
        mac = syn_sip.finalize(syn_sip.compress(syn_sip.compress(state, words["m4_mac"]), words["m5_mac"]))
        expect(flow == syn_sip.flow_hash(key, tup), "flow hash from the shared state")
        expect(mac == syn_sip.mac(key, tup, index * 7919, index & 0xFF, index * 104729),
               "MAC from the shared state")
        expect(int(batch[index]) == flow, "NumPy batch flow hash")
    say(f"message layouts and branches: {count} tuples")


def run(vectors=400, quiet=False, seed=11):
    say = (lambda text: None) if quiet else print
    rng = random.Random(seed)
    check_published(say)
    check_package(rng, vectors, say)
    check_layouts(rng, max(16, vectors // 4), say)


def main():
    parser = argparse.ArgumentParser(description="self-check of the proxy model's SipHash and layouts")
    parser.add_argument("--vectors", type=int, default=2000)
    parser.add_argument("--seed", type=int, default=11)
    args = parser.parse_args()
    try:
        run(args.vectors, seed=args.seed)
    except SelfCheckError as error:
        print(f"FAIL selfcheck: {error}")
        return 1
    print("PASS selfcheck")
    return 0


if __name__ == "__main__":
    sys.exit(main())
