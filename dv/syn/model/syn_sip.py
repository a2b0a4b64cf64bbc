import numpy as np

M32 = (1 << 32) - 1
M64 = (1 << 64) - 1
M128 = (1 << 128) - 1

FLOW_BYTES = 36
MAC_BYTES = 45
SHARED_WORDS = 4
FLOW_ROUNDS = 14
MAC_ROUNDS = 16

# initialization constants, "somepseudorandomlygeneratedbytes"
IV = (0x736F6D6570736575, 0x646F72616E646F6D, 0x6C7967656E657261, 0x7465646279746573)


def rotl(value, amount):
    return ((value << amount) | (value >> (64 - amount))) & M64


def sipround(v0, v1, v2, v3):
    v0 = (v0 + v1) & M64
    v1 = rotl(v1, 13) ^ v0
    v0 = rotl(v0, 32)
    v2 = (v2 + v3) & M64
    v3 = rotl(v3, 16) ^ v2
    v0 = (v0 + v3) & M64
    v3 = rotl(v3, 21) ^ v0
    v2 = (v2 + v1) & M64
    v1 = rotl(v1, 17) ^ v2
    v2 = rotl(v2, 32)
    return v0, v1, v2, v3


def message_words(message):
    """64-bit words as SipHash reads them, the last one padded and carrying the length byte."""
    tail = len(message) & 7
    padded = bytes(message) + bytes(7 - tail) + bytes([len(message) & 0xFF])
    return [int.from_bytes(padded[8 * i:8 * i + 8], "little") for i in range(len(padded) // 8)]


def initial_state(key):
    k0 = key & M64
    k1 = (key >> 64) & M64
    return [IV[0] ^ k0, IV[1] ^ k1, IV[2] ^ k0, IV[3] ^ k1]


def compress(state, word):
    v0, v1, v2, v3 = state
    v3 ^= word
    v0, v1, v2, v3 = sipround(v0, v1, v2, v3)
    v0, v1, v2, v3 = sipround(v0, v1, v2, v3)
    return [v0 ^ word, v1, v2, v3]


def finalize(state):
    v0, v1, v2, v3 = state
    v2 ^= 0xFF
    for _ in range(4):
        v0, v1, v2, v3 = sipround(v0, v1, v2, v3)
    return v0 ^ v1 ^ v2 ^ v3


def siphash24_words(key, words):
    state = initial_state(key)
    for word in words:
        state = compress(state, word)
    return finalize(state)


def siphash24(key, message):
    """SipHash-2-4 of a byte string under a 128-bit key whose byte i is key bits 8i+7:8i."""
    return siphash24_words(key, message_words(message))


# message layouts

def tuple_bytes(tup):
    client_addr, server_addr, client_port, server_port = tup
    return (client_addr.to_bytes(16, "big") + server_addr.to_bytes(16, "big")
            + client_port.to_bytes(2, "big") + server_port.to_bytes(2, "big"))


def flow_message(tup):
    return tuple_bytes(tup)


def mac_message(tup, isn, option_byte, slot):
    return tuple_bytes(tup) + (isn & M32).to_bytes(4, "big") + bytes([option_byte & 0xFF]) + \
        (slot & M32).to_bytes(4, "big")


def sip_msg(tup, isn=0, option_byte=0, slot=0):
    """The message words of both hashes, named as the engine's input fields."""
    flow = message_words(flow_message(tup))
    mac = message_words(mac_message(tup, isn, option_byte, slot))
    assert flow[:SHARED_WORDS] == mac[:SHARED_WORDS]
    return {"m0": flow[0], "m1": flow[1], "m2": flow[2], "m3": flow[3], "m4_flow": flow[4],
            "m4_mac": mac[4], "m5_mac": mac[5]}


def flow_hash(key, tup):
    return siphash24(key, flow_message(tup))


def mac(key, tup, isn, option_byte, slot):
    return siphash24(key, mac_message(tup, isn, option_byte, slot))


# NumPy batch form for long traces; uint64 arithmetic wraps, which is what SipHash wants

def _rotl_np(value, amount):
    return (value << np.uint64(amount)) | (value >> np.uint64(64 - amount))


def _round_np(v0, v1, v2, v3):
    v0 = v0 + v1
    v1 = _rotl_np(v1, 13) ^ v0
    v0 = _rotl_np(v0, 32)
    v2 = v2 + v3
    v3 = _rotl_np(v3, 16) ^ v2
    v0 = v0 + v3
    v3 = _rotl_np(v3, 21) ^ v0
    v2 = v2 + v1
    v1 = _rotl_np(v1, 17) ^ v2
    v2 = _rotl_np(v2, 32)
    return v0, v1, v2, v3


def siphash24_batch(key, words):
    """words: uint64 array of shape (n, w), one padded message per row. Returns n hashes."""
    words = np.asarray(words, dtype=np.uint64)
    count = words.shape[0]
    state = [np.full(count, value, dtype=np.uint64) for value in initial_state(key)]
    v0, v1, v2, v3 = state
    for column in range(words.shape[1]):
        word = words[:, column]
        v3 = v3 ^ word
        v0, v1, v2, v3 = _round_np(v0, v1, v2, v3)
        v0, v1, v2, v3 = _round_np(v0, v1, v2, v3)
        v0 = v0 ^ word
    v2 = v2 ^ np.uint64(0xFF)
    for _ in range(4):
        v0, v1, v2, v3 = _round_np(v0, v1, v2, v3)
    return v0 ^ v1 ^ v2 ^ v3
