# ==============================================================================
# framing.py : PHY header, HCS, CRC-32 and section sizes
# ==============================================================================

import math
import zlib

import numpy as np

# ------------------------------------------------------------------------------
# Limits and sizes
# ------------------------------------------------------------------------------
MAX_MHR_LEN = 16
MAX_PAYLOAD_LEN = 1500
MIN_N_REP = 16
MAX_N_REP = 128

HEADER_BITS = 24
HCS_BITS = 16
CRC32_BITS = 32

PAIR_SAMPLES = 2048
BLOCK_SAMPLES = 4096
MCIDS_SAMPLES = 512

RATE_FIELD = (2, 3)
MHR_FIELD = (5, 5)
LENGTH_FIELD = (10, 14)


# ------------------------------------------------------------------------------
# Bit helpers
# ------------------------------------------------------------------------------
def octets_to_bits(octets):
    """Each octet least significant bit first."""
    data = np.frombuffer(bytes(octets), dtype=np.uint8)
    return np.unpackbits(data, bitorder="little")


def bits_to_octets(bits):
    bits = np.asarray(bits, dtype=np.uint8)
    return np.packbits(bits, bitorder="little").tobytes()


def value_to_bits(value, width):
    """Least significant bit first."""
    return np.array([(value >> i) & 1 for i in range(width)], dtype=np.uint8)


def bits_to_value(bits):
    return sum(int(bit) << i for i, bit in enumerate(bits))


# ------------------------------------------------------------------------------
# PHY header
# ------------------------------------------------------------------------------
def phy_header(rate, mhr_len, payload_len):
    """24-bit PHY header value, h_0 in bit 0."""
    return (rate << RATE_FIELD[0]) | (mhr_len << MHR_FIELD[0]) | (payload_len << LENGTH_FIELD[0])


def _field(value, field):
    start, width = field
    return (value >> start) & ((1 << width) - 1)


def parse_phy_header(value):
    """Return (rate, mhr_len, payload_len, valid) of a 24-bit header value."""
    rate = _field(value, RATE_FIELD)
    mhr_len = _field(value, MHR_FIELD)
    payload_len = _field(value, LENGTH_FIELD)
    valid = rate <= 5 and mhr_len <= MAX_MHR_LEN and payload_len <= MAX_PAYLOAD_LEN
    return rate, mhr_len, payload_len, valid


# ------------------------------------------------------------------------------
# Checks
# ------------------------------------------------------------------------------
def hcs_register(bits, register=0xFFFF):
    for bit in bits:
        feedback = int(bit) ^ (register >> 15)
        register = (register << 1) & 0xFFFF
        if feedback:
            register ^= 0x1021
    return register


def hcs(header_value, mhr=b""):
    """CRC-16 over the PHY header and MAC header bits in transmit order."""
    bits = np.concatenate([value_to_bits(header_value, HEADER_BITS), octets_to_bits(mhr)])
    return hcs_register(bits) ^ 0xFFFF


def hcs_to_bits(value):
    """HCS bit 15 first."""
    return np.array([(value >> (15 - i)) & 1 for i in range(HCS_BITS)], dtype=np.uint8)


def bits_to_hcs(bits):
    return sum(int(bit) << (15 - i) for i, bit in enumerate(bits))


def crc32(payload):
    return zlib.crc32(bytes(payload)) & 0xFFFFFFFF


def crc32_octets(payload):
    return crc32(payload).to_bytes(4, "little")


# ------------------------------------------------------------------------------
# Section sizes
# ------------------------------------------------------------------------------
def header_blocks(mhr_len):
    """N_h = 1 + ceil((8 M + 16) / 24)."""
    return 1 + math.ceil((8 * mhr_len + HCS_BITS) / HEADER_BITS)


def payload_blocks(payload_len, bits_per_block):
    """N_p = ceil((8 L + 32) / B)."""
    return math.ceil((8 * payload_len + CRC32_BITS) / bits_per_block)


def frame_samples(n_rep, n_header, n_payload):
    """S = 2048 (N_rep + 8) + 4096 (N_h + N_p)."""
    return PAIR_SAMPLES * (n_rep + 8) + BLOCK_SAMPLES * (n_header + n_payload)


def sfd_offset(n_rep):
    return PAIR_SAMPLES * (n_rep + 8)


# ------------------------------------------------------------------------------
# STS frames
# ------------------------------------------------------------------------------
STS_GAP_SAMPLES = 1024
STS_CHIP_SAMPLES = 4096
STS_SEGMENT_SAMPLES = STS_GAP_SAMPLES + STS_CHIP_SAMPLES
STS_SEGMENTS = {0: 1, 1: 2, 2: 4}


def sts_segments(code):
    """N_seg of an STS_SEG code, None for the refused code 3."""
    return STS_SEGMENTS.get(code)


def sts_frame_samples(n_rep, n_seg):
    """S = 2048 (N_rep + 8) + 5120 N_seg."""
    return PAIR_SAMPLES * (n_rep + 8) + STS_SEGMENT_SAMPLES * n_seg


def sts_chip_start(n_rep, segment):
    """First sample of a segment's chips, after its gap."""
    return sfd_offset(n_rep) + STS_SEGMENT_SAMPLES * segment + STS_GAP_SAMPLES
