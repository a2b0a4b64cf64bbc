import os
import sys

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

import stimulus  # noqa: E402
from stimulus import ScenarioBuilder, format_stim, parse_stim, write_files  # noqa: E402,F401
from shm_params import REG  # noqa: E402


def make_desc(src, dst, ipv4, dst_port=80, protocol=6, src_port=40000, ingress_port=0, junk=0):
    """Descriptor word. junk fills the ignored bits (upper address bits of IPv4, reserved fields)."""
    if ipv4:
        src = (src & 0xFFFFFFFF) | ((junk & ((1 << 96) - 1)) << 32)
        dst = (dst & 0xFFFFFFFF) | (((junk >> 17) & ((1 << 96) - 1)) << 32)
    word = src & ((1 << 128) - 1)
    word |= (dst & ((1 << 128) - 1)) << 128
    word |= (1 if ipv4 else 0) << 256
    word |= ((junk >> 5) & 0x7F) << 257
    word |= (src_port & 0xFFFF) << 264
    word |= (dst_port & 0xFFFF) << 280
    word |= (protocol & 0xFF) << 296
    word |= (ingress_port & 0xFFFF) << 304
    word |= ((junk >> 40) & 0xFFFFFFFF) << 320
    return word


class Stim(stimulus.Stim):
    REGISTERS = REG
