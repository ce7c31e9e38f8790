# ==============================================================================
# test_rx_float.py : floating-point receiver decoding
# ==============================================================================

import numpy as np
import pytest

from mub_model import framing, transmit
from mub_model.channel import add_noise, apply_taps, three_tap_channel
from mub_model.rx_float import Finger, receive


def random_frame(rate, mhr_len, length, seed, n_rep=16):
    rng = np.random.default_rng(seed)
    mhr = rng.integers(0, 256, mhr_len, dtype=np.uint8).tobytes()
    payload = rng.integers(0, 256, length, dtype=np.uint8).tobytes()
    return transmit(rate, mhr, payload, n_rep)


def assert_decoded(result, frame):
    assert result.header_valid
    assert (result.rate, result.mhr_len, result.payload_len) == (
        frame.rate, len(frame.mhr), len(frame.payload))
    assert result.hcs_ok and result.crc_ok
    assert result.mhr == frame.mhr
    assert result.payload == frame.payload


# ------------------------------------------------------------------------------
# Clean channels
# ------------------------------------------------------------------------------
@pytest.mark.parametrize("rate", range(6))
def test_single_path_every_rate(rate):
    frame = random_frame(rate, 9, 333, seed=rate)
    result = receive(frame.samples, frame.sfd_offset, [Finger(0, 1.0)])
    assert_decoded(result, frame)


@pytest.mark.parametrize("rate", [0, 3, 4])
@pytest.mark.parametrize("chip_samples", [1, 2])
def test_three_taps_no_noise(rate, chip_samples):
    rng = np.random.default_rng(40 + rate)
    frame = random_frame(rate, 4, 200, seed=50 + rate)
    taps = three_tap_channel(rng)
    received = apply_taps(frame.samples, taps)
    result = receive(received, frame.sfd_offset, taps, chip_samples=chip_samples)
    assert_decoded(result, frame)


def test_receive_with_offset_and_gain():
    frame = random_frame(5, 0, 64, seed=7)
    lead = 1234
    gain = 0.3 * np.exp(1j * 2.0)
    received = np.concatenate([np.zeros(lead), gain * frame.samples])
    result = receive(received, lead + frame.sfd_offset, [Finger(0, gain)])
    assert_decoded(result, frame)


# ------------------------------------------------------------------------------
# Noise
# ------------------------------------------------------------------------------
def test_noisy_three_taps_decode():
    rng = np.random.default_rng(5)
    frame = random_frame(4, 2, 400, seed=6)
    taps = three_tap_channel(rng)
    received = add_noise(apply_taps(frame.samples, taps), 1.0, rng)
    result = receive(received, frame.sfd_offset, taps)
    assert_decoded(result, frame)
    assert 0.0 < result.noise_var < 0.01


def test_link_quality_falls_with_noise():
    frame = random_frame(3, 0, 100, seed=8)
    qualities = []
    for noise_var in (1.0, 30.0, 300.0):
        rng = np.random.default_rng(9)
        received = add_noise(frame.samples, noise_var, rng)
        result = receive(received, frame.sfd_offset, [Finger(0, 1.0)],
                         known_header=(3, 0, 100))
        qualities.append(result.link_quality)
    assert qualities[0] > qualities[1] > qualities[2]


def test_heavy_noise_gives_errors():
    rng = np.random.default_rng(11)
    frame = random_frame(5, 0, 200, seed=12)
    received = add_noise(frame.samples, 2000.0, rng)
    result = receive(received, frame.sfd_offset, [Finger(0, 1.0)], known_header=(5, 0, 200))
    assert not result.crc_ok
    assert result.payload != frame.payload


# ------------------------------------------------------------------------------
# Header and payload checks
# ------------------------------------------------------------------------------
def test_invalid_header_stops_decoding():
    frame = random_frame(2, 0, 10, seed=13)
    bad = transmit(2, b"", frame.payload, 16, header_value=framing.phy_header(6, 0, 10))
    result = receive(bad.samples, bad.sfd_offset, [Finger(0, 1.0)])
    assert not result.header_valid
    assert result.rate == 6
    assert result.payload_llr is None and result.payload == b""


def swap_block(frame, other, block):
    samples = frame.samples.copy()
    start = frame.sfd_offset + 4096 * block
    samples[start:start + 4096] = other.samples[start:start + 4096]
    return samples


def test_hcs_failure_detected():
    frame = random_frame(3, 2, 50, seed=14)
    other = transmit(3, bytes(b ^ 0xFF for b in frame.mhr), frame.payload, 16)
    samples = swap_block(frame, other, 1)
    result = receive(samples, frame.sfd_offset, [Finger(0, 1.0)])
    assert result.header_valid
    assert not result.hcs_ok
    assert result.crc_ok


def test_crc_failure_detected():
    frame = random_frame(4, 0, 300, seed=15)
    other = transmit(4, b"", bytes(b ^ 0x01 for b in frame.payload), 16)
    samples = swap_block(frame, other, frame.n_header + 1)
    result = receive(samples, frame.sfd_offset, [Finger(0, 1.0)])
    assert result.hcs_ok
    assert not result.crc_ok
    assert result.payload != frame.payload
