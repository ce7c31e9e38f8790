# ==============================================================================
# test_framing.py : PHY header, HCS, CRC-32 and frame sizes
# ==============================================================================

import math
import zlib

import numpy as np
import pytest

from mub_model import framing, transmit
from mub_model.mapping import RATES

BITS_PER_BLOCK = {0: 24, 1: 48, 2: 96, 3: 192, 4: 384, 5: 576}


# ------------------------------------------------------------------------------
# Header and checks
# ------------------------------------------------------------------------------
def test_phy_header_example():
    assert framing.phy_header(3, 2, 12) == 0x00304C
    assert framing.parse_phy_header(0x00304C) == (3, 2, 12, True)


@pytest.mark.parametrize("value,valid", [
    (framing.phy_header(6, 0, 0), False),
    (framing.phy_header(7, 0, 0), False),
    (framing.phy_header(0, 17, 0), False),
    (framing.phy_header(0, 0, 1501), False),
    (framing.phy_header(5, 16, 1500), True),
    (framing.phy_header(0, 0, 0) | 0x3, True),
])
def test_phy_header_validity(value, valid):
    assert framing.parse_phy_header(value)[3] == valid


def test_hcs_worked_example():
    assert framing.hcs(0x00304C, bytes([0xA5, 0x3C])) == 0xFCF8
    assert framing.hcs(0x00304C) == 0xDDCB


def bitwise_crc16(bits):
    register = 0xFFFF
    for bit in bits:
        top = (register >> 15) & 1
        register = ((register << 1) & 0xFFFF) ^ (0x1021 if bit ^ top else 0)
    return register ^ 0xFFFF


def test_hcs_random_against_bitwise():
    rng = np.random.default_rng(3)
    for _ in range(20):
        mhr = rng.integers(0, 256, rng.integers(0, 17), dtype=np.uint8).tobytes()
        header = framing.phy_header(int(rng.integers(0, 6)), len(mhr), int(rng.integers(0, 1501)))
        bits = [(header >> i) & 1 for i in range(24)]
        bits += [(octet >> i) & 1 for octet in mhr for i in range(8)]
        assert framing.hcs(header, mhr) == bitwise_crc16(bits)


def test_hcs_bit_order():
    assert list(framing.hcs_to_bits(0x8001)) == [1] + [0] * 14 + [1]
    assert framing.bits_to_hcs(framing.hcs_to_bits(0xFCF8)) == 0xFCF8


def test_crc32_check_value():
    assert framing.crc32(b"123456789") == 0xCBF43926
    assert framing.crc32_octets(b"123456789") == bytes([0x26, 0x39, 0xF4, 0xCB])
    assert framing.crc32(b"") == zlib.crc32(b"")


def test_octet_bit_order():
    assert list(framing.octets_to_bits(b"\x01\x80")) == [1] + [0] * 14 + [1]
    assert framing.bits_to_octets(framing.octets_to_bits(b"\xA5\x3C")) == b"\xA5\x3C"


# ------------------------------------------------------------------------------
# Section sizes and frame length
# ------------------------------------------------------------------------------
def test_rate_table():
    for rate in RATES:
        assert rate.bits_per_block == BITS_PER_BLOCK[rate.code]
    assert [rate.prespread for rate in RATES] == [4, 2, 1, 1, 1, 1]


@pytest.mark.parametrize("mhr_len,n_header", [(0, 2), (1, 2), (2, 3), (4, 3), (5, 4), (16, 7)])
def test_header_blocks(mhr_len, n_header):
    assert framing.header_blocks(mhr_len) == n_header
    assert framing.header_blocks(mhr_len) == 1 + math.ceil((8 * mhr_len + 16) / 24)


def test_header_blocks_range():
    assert sorted({framing.header_blocks(m) for m in range(17)}) == [2, 3, 4, 5, 6, 7]


def payload_lengths(bits_per_block):
    """Edge lengths: 0, the limit, and both sides of each block boundary."""
    lengths = {0, 1, 1500}
    for blocks in (1, 2, 7):
        exact = (blocks * bits_per_block - 32) / 8
        for length in (math.floor(exact), math.ceil(exact), math.ceil(exact) + 1):
            if 0 <= length <= 1500:
                lengths.add(length)
    return sorted(lengths)


@pytest.mark.parametrize("rate", range(6))
def test_frame_length_every_rate(rate):
    bits_per_block = BITS_PER_BLOCK[rate]
    for length in payload_lengths(bits_per_block):
        for mhr_len, n_rep in ((0, 16), (5, 17), (16, 33)):
            n_header = 1 + math.ceil((8 * mhr_len + 16) / 24)
            n_payload = math.ceil((8 * length + 32) / bits_per_block)
            frame = transmit(rate, bytes(mhr_len), bytes(length), n_rep)
            assert frame.n_header == n_header
            assert frame.n_payload == n_payload
            assert frame.num_samples == 2048 * (n_rep + 8) + 4096 * (n_header + n_payload)
            assert frame.sfd_offset == 2048 * (n_rep + 8)
            assert len(frame.block_bits) == n_header + n_payload


@pytest.mark.parametrize("rate,mhr,length,n_rep", [
    (6, 0, 0, 16), (0, 17, 0, 16), (0, 0, 1501, 16), (0, 0, 0, 15), (0, 0, 0, 129)])
def test_transmit_rejects_out_of_range(rate, mhr, length, n_rep):
    with pytest.raises(ValueError):
        transmit(rate, bytes(mhr), bytes(length), n_rep)
