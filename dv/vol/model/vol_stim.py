import os
import sys

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))

from stimulus import ScenarioBuilder, Stim, format_stim, write_files  # noqa: E402,F401

M128 = (1 << 128) - 1


def make_desc(src, dst, ipv4, frame_len=64, dst_port=80, protocol=6, src_port=40000, ingress_port=0, junk=0):
    """Descriptor word. junk fills the bits the meter ignores (upper IPv4 address bits, reserved fields)."""
    if ipv4:
        src = (src & 0xFFFFFFFF) | ((junk & ((1 << 96) - 1)) << 32)
        dst = (dst & 0xFFFFFFFF) | (((junk >> 17) & ((1 << 96) - 1)) << 32)
    word = src & M128
    word |= (dst & M128) << 128
    word |= (1 if ipv4 else 0) << 256
    word |= ((junk >> 5) & 0x7F) << 257
    word |= (src_port & 0xFFFF) << 264
    word |= (dst_port & 0xFFFF) << 280
    word |= (protocol & 0xFF) << 296
    word |= (ingress_port & 0xFFFF) << 304
    word |= (frame_len & 0xFFFF) << 320
    word |= ((junk >> 40) & 0xFFFF) << 336
    return word


def frame_len_of(desc):
    return (desc >> 320) & 0xFFFF
