# ==============================================================================
# mapping.py : rates, Gray maps, constellations and soft demapping
# ==============================================================================

import dataclasses
import math

import numpy as np

from .codes import CCDM_SIZE

# ------------------------------------------------------------------------------
# Rate table
# ------------------------------------------------------------------------------
CONSTELLATION_SCALE = 128
DAC_GAINS = {1: 40, 2: 57, 4: 80}


@dataclasses.dataclass(frozen=True)
class Rate:
    code: int
    mapping: str
    bits_per_symbol: int
    prespread: int
    rate_mbps: float

    @property
    def symbols_per_block(self):
        return CCDM_SIZE // self.prespread

    @property
    def bits_per_block(self):
        return self.symbols_per_block * self.bits_per_symbol

    @property
    def gain(self):
        return DAC_GAINS[self.prespread]


RATES = (
    Rate(0, "BPSK", 1, 4, 5.85),
    Rate(1, "BPSK", 1, 2, 11.7),
    Rate(2, "BPSK", 1, 1, 23.4),
    Rate(3, "QPSK", 2, 1, 46.8),
    Rate(4, "16-QAM", 4, 1, 93.6),
    Rate(5, "64-QAM", 6, 1, 140.4),
)
HEADER_RATE = RATES[0]

# ------------------------------------------------------------------------------
# Levels
# ------------------------------------------------------------------------------
# Integer per level at scale 128, keyed by bits per symbol
LEVEL_VALUES = {
    1: {1: 128},
    2: {1: 91},
    4: {1: 40, 3: 121},
    6: {1: 20, 3: 59, 5: 99, 7: 138},
}


def rail_bits(bits_per_symbol):
    """Bits per rail (in-phase, quadrature)."""
    if bits_per_symbol == 1:
        return 1, 0
    return bits_per_symbol // 2, bits_per_symbol // 2


def mean_level_power(bits_per_symbol):
    """Mean |symbol|^2 in level units over the whole constellation."""
    in_phase, quadrature = rail_bits(bits_per_symbol)
    power = 0.0
    for width in (in_phase, quadrature):
        if width:
            levels = [2 * index + 1 for index in range(1 << (width - 1))]
            power += float(np.mean(np.square(levels)))
    return power


def ideal_level_value(bits_per_symbol, level):
    """Unit-power level value at scale 128, before rounding."""
    return level * CONSTELLATION_SCALE / math.sqrt(mean_level_power(bits_per_symbol))


def gray_index(bits):
    """Gray code (first bit most significant) to its binary index."""
    index = 0
    running = 0
    for bit in bits:
        running ^= int(bit)
        index = (index << 1) | running
    return index


def rail_level(bits):
    """Signed level of one rail: sign bit, then Gray magnitude bits."""
    magnitude = 2 * gray_index(bits[1:]) + 1
    return -magnitude if bits[0] else magnitude


def _rail_table(width, bits_per_symbol):
    """Integer value of every label of a rail, label read first bit first."""
    table = np.zeros(1 << width, dtype=np.int64)
    for label in range(1 << width):
        bits = [(label >> (width - 1 - i)) & 1 for i in range(width)]
        level = rail_level(bits)
        value = LEVEL_VALUES[bits_per_symbol][abs(level)]
        table[label] = value if level > 0 else -value
    return table


def map_bits(bits, bits_per_symbol):
    """Map bits (transmit order) to symbols; returns (re, im) int arrays."""
    bits = np.asarray(bits, dtype=np.int64).reshape(-1, bits_per_symbol)
    in_phase, quadrature = rail_bits(bits_per_symbol)
    weights_i = 1 << np.arange(in_phase - 1, -1, -1)
    re = _rail_table(in_phase, bits_per_symbol)[bits[:, :in_phase] @ weights_i]
    if quadrature:
        weights_q = 1 << np.arange(quadrature - 1, -1, -1)
        im = _rail_table(quadrature, bits_per_symbol)[bits[:, in_phase:] @ weights_q]
    else:
        im = np.zeros_like(re)
    return re, im


# ------------------------------------------------------------------------------
# Soft demapping
# ------------------------------------------------------------------------------
def _ideal_rail_points(width, bits_per_symbol):
    """Ideal values (unit power, scale 1) and label bits of every rail point."""
    values = []
    labels = []
    for label in range(1 << width):
        bits = [(label >> (width - 1 - i)) & 1 for i in range(width)]
        level = rail_level(bits)
        values.append(ideal_level_value(bits_per_symbol, level) / CONSTELLATION_SCALE)
        labels.append(bits)
    return np.array(values), np.array(labels, dtype=np.uint8)


def _rail_llr(values, width, bits_per_symbol, noise_var_rail):
    points, labels = _ideal_rail_points(width, bits_per_symbol)
    distance = np.square(values[:, None] - points[None, :])
    llr = np.empty((len(values), width))
    for bit in range(width):
        zero = distance[:, labels[:, bit] == 0].min(axis=1)
        one = distance[:, labels[:, bit] == 1].min(axis=1)
        llr[:, bit] = (one - zero) / (2.0 * noise_var_rail)
    return llr


def soft_demap(symbols, bits_per_symbol, noise_var):
    """Max-log LLRs (positive means bit 0) of unit-power complex symbols.

    noise_var is the complex noise variance per symbol. Returns a flat array
    of LLRs in transmit order.
    """
    symbols = np.asarray(symbols, dtype=np.complex128)
    in_phase, quadrature = rail_bits(bits_per_symbol)
    noise_var_rail = max(noise_var / 2.0, 1e-12)
    parts = [_rail_llr(symbols.real, in_phase, bits_per_symbol, noise_var_rail)]
    if quadrature:
        parts.append(_rail_llr(symbols.imag, quadrature, bits_per_symbol, noise_var_rail))
    return np.concatenate(parts, axis=1).reshape(-1)
