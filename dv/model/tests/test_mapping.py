# ==============================================================================
# test_mapping.py : Gray maps, constellations and unit power
# ==============================================================================

import itertools
import math

import numpy as np
import pytest

from mub_model import transmit
from mub_model.mapping import LEVEL_VALUES, map_bits, soft_demap
from spec_tables import FIXED_VALUES, RAIL_LEVELS

MEAN_LEVEL_POWER = {1: 1, 2: 2, 4: 10, 6: 42}


def expected_symbol(bits, bits_per_symbol):
    rail = max(1, bits_per_symbol // 2)
    levels = [RAIL_LEVELS[rail][tuple(bits[:rail])]]
    levels.append(RAIL_LEVELS[rail][tuple(bits[rail:])] if bits_per_symbol > 1 else 0)
    values = [int(math.copysign(FIXED_VALUES[bits_per_symbol][abs(level)], level)) if level else 0
              for level in levels]
    return values[0], values[1]


@pytest.mark.parametrize("bits_per_symbol", [1, 2, 4, 6])
def test_gray_map_every_label(bits_per_symbol):
    labels = list(itertools.product((0, 1), repeat=bits_per_symbol))
    re, im = map_bits(np.array(labels).reshape(-1), bits_per_symbol)
    for label, got_re, got_im in zip(labels, re, im):
        assert (got_re, got_im) == expected_symbol(label, bits_per_symbol), label


def test_16qam_example():
    re, im = map_bits([0, 1, 1, 1], 4)
    assert (re[0], im[0]) == (121, -121)


def test_bpsk_uses_in_phase_only():
    re, im = map_bits([0, 1, 1, 0], 1)
    assert list(re) == [128, -128, -128, 128]
    assert not im.any()


@pytest.mark.parametrize("bits_per_symbol", [1, 2, 4, 6])
def test_fixed_point_values(bits_per_symbol):
    assert LEVEL_VALUES[bits_per_symbol] == FIXED_VALUES[bits_per_symbol]
    for level, value in FIXED_VALUES[bits_per_symbol].items():
        ideal = level * 128 / math.sqrt(MEAN_LEVEL_POWER[bits_per_symbol])
        assert value == math.floor(ideal + 0.5)


@pytest.mark.parametrize("bits_per_symbol", [1, 2, 4, 6])
def test_constellation_unit_power(bits_per_symbol):
    labels = np.array(list(itertools.product((0, 1), repeat=bits_per_symbol))).reshape(-1)
    re, im = map_bits(labels, bits_per_symbol)
    power = np.mean(re.astype(float) ** 2 + im.astype(float) ** 2) / 128 ** 2
    assert abs(power - 1.0) < 0.02


@pytest.mark.parametrize("rate", range(6))
def test_dac_power_per_rate(rate):
    # Every rate gives about 10 DAC steps RMS per complex sample
    rng = np.random.default_rng(rate)
    payload = rng.integers(0, 256, 1500, dtype=np.uint8).tobytes()
    frame = transmit(rate, b"", payload, 16)
    data = frame.block_dac[frame.n_header:]
    rms = math.sqrt(np.mean(np.abs(data) ** 2))
    assert 9.5 < rms < 10.5, rms
    assert np.max(np.abs(frame.iq)) <= 31


@pytest.mark.parametrize("bits_per_symbol", [1, 2, 4, 6])
def test_soft_demap_signs_give_labels(bits_per_symbol):
    labels = np.array(list(itertools.product((0, 1), repeat=bits_per_symbol))).reshape(-1)
    re, im = map_bits(labels, bits_per_symbol)
    llr = soft_demap((re + 1j * im) / 128.0, bits_per_symbol, 0.01)
    assert np.array_equal((llr < 0).astype(int), labels)
    assert np.all(np.abs(llr) > 0)
