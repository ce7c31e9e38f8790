# ==============================================================================
# test_sts_rx.py : floating-point STS correlator and first path
# ==============================================================================

import numpy as np
import pytest

from mub_model import sts
from mub_model.channel import add_noise, analog_receive
from mub_model.rx_float import Finger, StsResult, sts_correlate, sts_first_path
from mub_model.tx import transmit_sts

KEY = bytes.fromhex("000102030405060708090a0b0c0d0e0f")
HIGH_THRESH = 255


def received(frame, taps, snr_db=None, seed=0, lead=0):
    samples = analog_receive(np.concatenate([np.zeros(lead), frame.samples]), taps)
    if snr_db is not None:
        samples = add_noise(samples, 100.0 / 10.0 ** (snr_db / 10.0), np.random.default_rng(seed))
    return samples


def direct_correlation(samples, sfd_index, chips, n_seg, lag):
    """A[t] summed chip by chip from the formula."""
    total = 0
    for segment in range(n_seg):
        x = sfd_index + 1024 + 5120 * segment
        for n in range(2048):
            c = chips[2048 * segment + n]
            total += c * (samples[x + 2 * n + lag] + samples[x + 2 * n + 1 + lag])
    return total


def test_correlation_against_formula():
    frame = transmit_sts(KEY, 0x1234, 16, 2)
    rng = np.random.default_rng(3)
    samples = np.concatenate([frame.samples + rng.normal(0, 3, frame.num_samples),
                              np.zeros(16)])
    correlation = sts_correlate(samples, frame.sfd_offset, frame.chips, 2)
    for lag in (-48, -33, -1, 0, 1, 15):
        expected = direct_correlation(samples, frame.sfd_offset, frame.chips, 2, lag)
        assert abs(correlation[lag + 48] - expected) < 1e-6, lag
    assert abs(correlation[48] - 2 * 2048 * 20) < 2048


@pytest.mark.parametrize("n_seg", [1, 2, 4])
@pytest.mark.parametrize("fraction", np.arange(0.0, 1.0, 0.125))
def test_single_path_position(n_seg, fraction):
    frame = transmit_sts(KEY, 99, 16, n_seg)
    delay = 4 + fraction
    samples = received(frame, [Finger(delay, 0.7 * np.exp(1j))])
    result = sts_first_path(sts_correlate(samples, frame.sfd_offset, frame.chips, n_seg),
                            HIGH_THRESH)
    # the pair sum peaks at the middle of a held chip's first sample
    assert result.found
    assert abs(result.offset - (delay + 0.5)) < 3 / 64
    assert result.quality > 80


def test_first_path_ahead_of_stronger_path():
    frame = transmit_sts(KEY, 7, 16, 4)
    samples = received(frame, [Finger(2.0, 0.5), Finger(12.0, 1.0)], snr_db=0.0, seed=4)
    result = sts_first_path(sts_correlate(samples, frame.sfd_offset, frame.chips, 4), 128)
    assert result.first_lag in (1, 2, 3)
    assert abs(result.offset - 2.5) < 0.1


def test_segments_add_coherently():
    qualities = {}
    for n_seg in (1, 4):
        frame = transmit_sts(KEY, 500, 16, n_seg)
        values = []
        for seed in range(6):
            samples = received(frame, [Finger(3.0, 1.0)], snr_db=-15.0, seed=seed)
            values.append(sts_first_path(sts_correlate(samples, frame.sfd_offset, frame.chips,
                                                       n_seg), 64).quality)
        qualities[n_seg] = np.mean(values)
    # four times the chips: 6 dB more peak over noise, 8 log2(4) = 16 quality steps
    assert 12 < qualities[4] - qualities[1] < 20


def test_wrong_key_or_counter_finds_nothing():
    frame = transmit_sts(KEY, 1000, 16, 2)
    samples = received(frame, [Finger(3.0, 1.0)], snr_db=10.0, seed=8)
    for key, v in ((bytes(16), 1000), (KEY, 1001), (KEY, sts.advance(1000, 2))):
        chips = sts.chips(key, v, 2)
        result = sts_first_path(sts_correlate(samples, frame.sfd_offset, chips, 2), HIGH_THRESH)
        assert not result.found or result.quality < 30


def test_noise_alone():
    rng = np.random.default_rng(11)
    samples = add_noise(np.zeros(80000), 100.0, rng)
    chips = sts.chips(KEY, 0, 1)
    result = sts_first_path(sts_correlate(samples, 49152, chips, 1), HIGH_THRESH)
    assert isinstance(result, StsResult)
    assert not result.found
    assert result.offset is None


def test_early_preamble_copy_leaves_sts_on_real_path():
    frame = transmit_sts(KEY, 42, 16, 1)
    fake = frame.samples.copy()
    fake[frame.sfd_offset:] = 0
    real = np.concatenate([np.zeros(8), frame.samples])
    samples = analog_receive(real + np.concatenate([fake, np.zeros(8)]), [Finger(0.0, 1.0)])
    # the fake copy is 8 samples ahead of the real path, so the SFD index is the fake one's
    result = sts_first_path(sts_correlate(samples, frame.sfd_offset, frame.chips, 1),
                            HIGH_THRESH)
    assert abs(result.offset - 8.5) < 3 / 64
