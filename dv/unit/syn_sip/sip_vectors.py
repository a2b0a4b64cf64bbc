#!/usr/bin/env python3
"""Writes SipHash-2-4 vectors of the proxy's model for its flow hash and MAC, each one also computed
by the siphash24 package.

Each line holds the key (KEY[127:0] in hex), the 45-byte MAC message (byte 0 first), the flow hash
of its first 36 bytes and the MAC of all 45 bytes. The testbench reads the file with $fscanf.
"""
import argparse
import os
import random
import sys

import siphash24

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
sys.path.insert(0, os.path.join(ROOT, "dv", "syn", "model"))

import syn_sip  # noqa: E402

FLOW_BYTES = 36
MAC_BYTES = 45


# the model's hash, which the package must agree with
def sip(key, message):
    model = syn_sip.siphash24(int.from_bytes(key, "little"), message)
    package = int.from_bytes(siphash24.siphash24(message, key=key).digest(), "little")
    if model != package:
        raise SystemExit("model and siphash24 differ on key %s message %s" % (key.hex(), message.hex()))
    return model


def mapped(address):
    return bytes(10) + b"\xff\xff" + address.to_bytes(4, "big")


def message(rng, style):
    if style == "zero":
        return bytes(MAC_BYTES)
    if style == "ones":
        return b"\xff" * MAC_BYTES
    if style == "ipv4":
        tuple_bytes = mapped(rng.getrandbits(32)) + mapped(rng.getrandbits(32)) + rng.randbytes(4)
        return tuple_bytes + rng.randbytes(MAC_BYTES - FLOW_BYTES)
    return rng.randbytes(MAC_BYTES)


def key(rng, style):
    if style == "zero":
        return bytes(16)
    if style == "ones":
        return b"\xff" * 16
    return rng.randbytes(16)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True)
    parser.add_argument("--count", type=int, default=256)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    # the vector printed in the appendix of "SipHash: a fast short-input PRF" guards both
    paper_key = bytes(range(16))
    paper_message = bytes(range(15))
    if sip(paper_key, paper_message) != 0xA129CA6149BE45E5:
        print("the model disagrees with the SipHash paper's vector")
        return 1

    rng = random.Random(args.seed)
    styles = ["zero", "ones", "ipv4"]
    with open(args.out, "w") as out:
        for index in range(args.count):
            style = styles[index] if index < len(styles) else rng.choice(["ipv4", "ipv6", "ipv6"])
            k = key(rng, style if index < len(styles) else "random")
            m = message(rng, style)
            out.write("%032x %s %016x %016x\n" % (int.from_bytes(k, "little"), m.hex(),
                                                  sip(k, m[:FLOW_BYTES]), sip(k, m)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
