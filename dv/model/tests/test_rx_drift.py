# ==============================================================================
# test_rx_drift.py : float receiver under sample-clock offsets
# ==============================================================================

import numpy as np
import pytest

from mub_model import framing, transmit
from mub_model.channel import add_noise, analog_receive, three_tap_channel
from mub_model.mapping import RATES
from mub_model.rx_float import Finger, acquire, receive_frame, resample

LEAD = 5000
CARRIER_RATIO = 8.0


def drifting_frame(rate, length, seed, ppm_a, ppm_b, ebn0_db=None):
    """A frame from A to B through the analog path and three taps.

    Both devices take carrier and sample clock from one reference each, so
    the carrier offset is the ratio times the sampling offset.
    """
    rng = np.random.default_rng(seed)
    payload = rng.integers(0, 256, length, dtype=np.uint8).tobytes()
    frame = transmit(rate, b"", payload, 16)
    padded = np.concatenate([np.zeros(LEAD), frame.samples, np.zeros(LEAD)])
    fraction = rng.uniform()
    taps = [Finger(tap.delay + fraction, tap.weight) for tap in three_tap_channel(rng)]
    drift = (1.0 + ppm_b * 1e-6) / (1.0 + ppm_a * 1e-6) - 1.0
    step = 2.0 * np.pi * CARRIER_RATIO * (ppm_a - ppm_b) * 1e-6 / (1.0 + ppm_b * 1e-6)
    samples = analog_receive(padded, taps, drift=drift, step=step)
    if ebn0_db is not None:
        start = LEAD + frame.sfd_offset + framing.BLOCK_SAMPLES * frame.n_header
        power = np.mean(np.abs(samples[start:start + framing.BLOCK_SAMPLES * frame.n_payload])
                        ** 2)
        bit_energy = power * framing.BLOCK_SAMPLES / RATES[rate].bits_per_block
        samples = add_noise(samples, bit_energy / 10.0 ** (ebn0_db / 10.0), rng)
    return frame, samples, drift, step


def bit_errors(result, frame):
    if result is None or not (result.header_valid and result.hcs_ok):
        return 8 * len(frame.payload)
    sent = framing.octets_to_bits(frame.payload)
    got = framing.octets_to_bits(result.payload[:len(frame.payload)])
    return int(np.count_nonzero(sent != got))


# ------------------------------------------------------------------------------
# Resampling
# ------------------------------------------------------------------------------
def test_resample_band_limited():
    rng = np.random.default_rng(1)
    count = 1 << 15
    spectrum = np.zeros(count, dtype=np.complex128)
    band = int(0.4 * count)
    for part in (slice(0, band), slice(count - band, count)):
        spectrum[part] = rng.normal(size=band) + 1j * rng.normal(size=band)
    signal = np.fft.ifft(spectrum)

    drift = 37e-6
    out = resample(signal, drift)
    picked = np.arange(100, len(out) - 100, 97)
    frequencies = np.fft.fftfreq(count)
    exact = np.array([np.sum(spectrum * np.exp(2j * np.pi * frequencies * n * (1.0 + drift)))
                      for n in picked]) / count
    error = np.mean(np.abs(out[picked] - exact) ** 2) / np.mean(np.abs(exact) ** 2)
    assert 10.0 * np.log10(error) < -60.0


def test_resample_without_drift_is_identity():
    rng = np.random.default_rng(2)
    signal = rng.normal(size=5000) + 1j * rng.normal(size=5000)
    assert np.allclose(resample(signal, 0.0), signal[:len(signal) - 1])


# ------------------------------------------------------------------------------
# Carrier offset at the edge of the range
# ------------------------------------------------------------------------------
@pytest.mark.parametrize("ppm_a, ppm_b", [(20.0, -20.0), (-20.0, 20.0)])
def test_carrier_offset_unwrapped(ppm_a, ppm_b):
    # 40 ppm at ratio 8 turns the carrier by 0.65 cycle per pair
    _, samples, _, step = drifting_frame(3, 20, 3, ppm_a, ppm_b, ebn0_db=20.0)
    acquisition = acquire(samples)
    assert acquisition.carrier_step == pytest.approx(step, abs=2e-5)


# ------------------------------------------------------------------------------
# Decoding with drift
# ------------------------------------------------------------------------------
@pytest.mark.parametrize("ppm_a, ppm_b", [(20.0, -20.0), (-20.0, 20.0)])
def test_longest_frame_drift_tracked(ppm_a, ppm_b):
    frame, samples, drift, _ = drifting_frame(3, 1500, 4, ppm_a, ppm_b, ebn0_db=12.0)
    result, acquisition = receive_frame(samples, carrier_ratio=CARRIER_RATIO)
    assert acquisition.drift == pytest.approx(drift, abs=1e-7)
    assert result.crc_ok and result.payload == frame.payload

    # the same record without drift tracking loses most of the frame
    untracked, _ = receive_frame(samples)
    assert bit_errors(untracked, frame) > 1000


def test_no_offset_with_tracking():
    frame, samples, _, _ = drifting_frame(4, 600, 5, 0.0, 0.0, ebn0_db=16.0)
    result, acquisition = receive_frame(samples, carrier_ratio=CARRIER_RATIO)
    assert abs(acquisition.drift) < 1e-7
    assert result.crc_ok and result.payload == frame.payload
