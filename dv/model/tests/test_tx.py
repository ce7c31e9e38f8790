# ==============================================================================
# test_tx.py : frame structure and round trip through an ideal inverse
# ==============================================================================

import math
import zlib

import numpy as np
import pytest

from mub_model import codes, transmit
from spec_tables import FIXED_VALUES, RAIL_LEVELS

GAINS = {1: 40, 2: 57, 4: 80}
PRESPREAD = {0: 4, 1: 2, 2: 1, 3: 1, 4: 1, 5: 1}
BITS_PER_SYMBOL = {0: 1, 1: 1, 2: 1, 3: 2, 4: 4, 5: 6}
PILOTS = {0: 10, 4: -10, 8: 10, 12: -10}
DATA_POSITIONS = [m for m in range(16) if m not in PILOTS]


# ------------------------------------------------------------------------------
# Independent helpers
# ------------------------------------------------------------------------------
def sylvester16():
    matrix = np.array([[1]])
    while len(matrix) < 16:
        matrix = np.block([[matrix, matrix], [matrix, -matrix]])
    return matrix


def lfsr(length):
    state = [1] * 13 + [0, 0]
    while len(state) < length:
        state.append(state[-14] ^ state[-15])
    return np.array(state[:length], dtype=np.uint8)


def bits_lsb_first(octets):
    return [(octet >> i) & 1 for octet in octets for i in range(8)]


def crc16(bits):
    register = 0xFFFF
    for bit in bits:
        feedback = bit ^ (register >> 15)
        register = (register << 1) & 0xFFFF
        if feedback:
            register ^= 0x1021
    return register ^ 0xFFFF


def expected_block_bits(rate, mhr, payload):
    """Block bits in transmit order, written from the specification."""
    header = (rate << 2) | (len(mhr) << 5) | (len(payload) << 10)
    header_bits = [(header >> i) & 1 for i in range(24)]
    check = crc16(header_bits + bits_lsb_first(mhr))
    first = bits_lsb_first(mhr) + [(check >> (15 - i)) & 1 for i in range(16)]
    first += [0] * ((-len(first)) % 24)
    crc = zlib.crc32(payload)
    second = bits_lsb_first(payload) + bits_lsb_first(crc.to_bytes(4, "little"))
    bits_per_block = 96 // PRESPREAD[rate] * BITS_PER_SYMBOL[rate]
    second += [0] * ((-len(second)) % bits_per_block)
    stream = np.array(first + second, dtype=np.uint8) ^ lfsr(len(first) + len(second))
    blocks = [np.array(header_bits, dtype=np.uint8)]
    blocks += list(stream[:len(first)].reshape(-1, 24))
    blocks += list(stream[len(first):].reshape(-1, bits_per_block))
    return blocks, len(first) // 24 + 1


def symbol_values(bits, bits_per_symbol):
    """(re, im) integers of each symbol from the typed tables."""
    rail = max(1, bits_per_symbol // 2)
    table = FIXED_VALUES[bits_per_symbol]
    values = []
    for index in range(0, len(bits), bits_per_symbol):
        label = tuple(int(bit) for bit in bits[index:index + bits_per_symbol])
        level_i = RAIL_LEVELS[rail][label[:rail]]
        level_q = RAIL_LEVELS[rail][label[rail:]] if bits_per_symbol > 1 else 0
        re = int(math.copysign(table[abs(level_i)], level_i))
        im = int(math.copysign(table[abs(level_q)], level_q)) if level_q else 0
        values.append(complex(re, im))
    return np.array(values)


def decide_rail(values, bits_per_symbol):
    """Nearest constellation point per rail, returned as label bits."""
    rail = max(1, bits_per_symbol // 2)
    points = {}
    for label, level in RAIL_LEVELS[rail].items():
        points[label] = math.copysign(FIXED_VALUES[bits_per_symbol][abs(level)], level)
    labels = list(points)
    grid = np.array([points[label] for label in labels])
    nearest = np.argmin(np.abs(values[:, None] - grid[None, :]), axis=1)
    return np.array(labels, dtype=np.uint8)[nearest]


def ideal_inverse(frame):
    """Decode DAC samples to block bits with despreading and the transpose."""
    samples = frame.samples
    assert np.array_equal(samples[0::2], samples[1::2])
    chips = samples[0::2][frame.sfd_offset // 2:]
    groups = chips.reshape(-1, 8, 16, 16)
    q = (groups * sylvester16()).sum(axis=2) / 16
    assert np.array_equal(q, np.round(q))
    for position, value in PILOTS.items():
        assert np.all(q[:, :, position] == value)
    v = q[:, :, DATA_POSITIONS].reshape(-1, 96)
    assert np.max(np.abs(v.real)) <= 31 and np.max(np.abs(v.imag)) <= 31

    transposed = v @ codes.codeset_matrix().astype(float)
    decoded = []
    for block, rate in zip(transposed, frame.block_rates):
        prespread = PRESPREAD[rate]
        p = block / 64 * 4096 / GAINS[prespread]
        symbols = p[::prespread]
        bits_per_symbol = BITS_PER_SYMBOL[rate]
        rail_i = decide_rail(symbols.real, bits_per_symbol)
        if bits_per_symbol == 1:
            decoded.append(rail_i.reshape(-1))
        else:
            rail_q = decide_rail(symbols.imag, bits_per_symbol)
            decoded.append(np.concatenate([rail_i, rail_q], axis=1).reshape(-1))
    return decoded


# ------------------------------------------------------------------------------
# Structure
# ------------------------------------------------------------------------------
def test_preamble_and_sfd_samples():
    n_rep = 16
    frame = transmit(2, b"\x11", b"\x22\x33", n_rep)
    a, b = codes.golay_pair()
    preamble = frame.iq[:frame.sfd_offset]
    assert not preamble[:, 1].any()
    signs = [1] * n_rep + [-1, 1, -1, 1, 1, -1, -1, -1]
    for k, sign in enumerate(signs):
        pair = preamble[2048 * k:2048 * (k + 1), 0]
        expected = 10 * sign * np.concatenate([a, (-1) ** k * b])
        assert np.array_equal(pair, np.repeat(expected, 2)), k


@pytest.mark.parametrize("rate", range(6))
def test_block_dac_from_formula(rate):
    rng = np.random.default_rng(10 + rate)
    mhr = rng.integers(0, 256, 3, dtype=np.uint8).tobytes()
    payload = rng.integers(0, 256, 300, dtype=np.uint8).tobytes()
    frame = transmit(rate, mhr, payload, 16)
    blocks, n_header = expected_block_bits(rate, mhr, payload)
    assert frame.n_header == n_header
    assert len(blocks) == len(frame.block_bits)
    matrix = codes.codeset_matrix()

    for index, bits in enumerate(blocks):
        block_rate = 0 if index < n_header else rate
        assert np.array_equal(frame.block_bits[index], bits), index
        prespread = PRESPREAD[block_rate]
        p = np.zeros(96, dtype=complex)
        p[::prespread] = symbol_values(bits, BITS_PER_SYMBOL[block_rate])
        v = []
        for part in (p.real, p.imag):
            y = matrix @ part.astype(np.int64)
            assert np.max(np.abs(y)) < 2 ** 14
            v.append(np.clip((y * GAINS[prespread] + 2048) // 4096, -31, 31))
        assert np.array_equal(frame.block_dac[index], v[0] + 1j * v[1]), index


def test_mcids_chip_order():
    frame = transmit(4, b"", bytes(range(40)), 16)
    chips = frame.samples[frame.sfd_offset::2]
    hadamard = sylvester16()
    for block, group in ((0, 0), (1, 5), (frame.n_header, 7)):
        v = frame.block_dac[block]
        q = np.zeros(16, dtype=complex)
        for position, value in PILOTS.items():
            q[position] = value
        q[DATA_POSITIONS] = v[12 * group:12 * group + 12]
        start = 256 * (8 * block + group)
        for j in range(16):
            for m in range(16):
                assert chips[start + 16 * j + m] == hadamard[j][m] * q[m]


def test_dac_rounding_and_saturation():
    from mub_model.tx import dac_scale
    y = np.array([0, 51, 52, -51, -52, 8000, -8000])
    assert list(dac_scale(y, 40)) == [0, 0, 1, 0, -1, 31, -31]
    # Half-way values round up
    assert list(dac_scale(np.array([-2048, 2048, 6144]), 1)) == [0, 1, 2]


# ------------------------------------------------------------------------------
# Round trip
# ------------------------------------------------------------------------------
@pytest.mark.parametrize("rate", range(6))
@pytest.mark.parametrize("mhr_len,length", [(0, 0), (16, 1500), (7, 97)])
def test_round_trip_ideal_inverse(rate, mhr_len, length):
    rng = np.random.default_rng(100 * rate + mhr_len + length)
    mhr = rng.integers(0, 256, mhr_len, dtype=np.uint8).tobytes()
    payload = rng.integers(0, 256, length, dtype=np.uint8).tobytes()
    frame = transmit(rate, mhr, payload, 16)
    decoded = ideal_inverse(frame)
    expected, _ = expected_block_bits(rate, mhr, payload)
    assert len(decoded) == len(expected)
    for index, (got, want) in enumerate(zip(decoded, expected)):
        assert np.array_equal(got, want), index


def test_frame_samples_function():
    from mub_model import frame_samples
    samples, offset = frame_samples(1, b"\x01", b"\x02", 20)
    assert offset == 2048 * 28
    assert samples.dtype == np.complex128
    assert np.array_equal(samples, np.round(samples))
