# ==============================================================================
# channel.py : tapped-delay channel and AWGN for receive models
# ==============================================================================

import math

import numpy as np

from .rx_float import Finger

# Three-tap profile: delay in samples, power in dB
THREE_TAP_DELAYS = (0, 3, 8)
THREE_TAP_POWERS_DB = (0.0, -3.0, -6.0)

# Analog path: held DAC samples through a Gaussian filter, -3 dB at 250 MHz
SAMPLE_NS = 1.0016
FILTER_3DB_GHZ = 0.25
PULSE_LEFT = 3
PULSE_RIGHT = 4
PULSE_STEPS = 1024


def three_tap_channel(rng):
    """Taps of the three-tap profile with random phases and unit total power."""
    powers = 10.0 ** (np.array(THREE_TAP_POWERS_DB) / 10.0)
    powers /= powers.sum()
    phases = rng.uniform(0.0, 2.0 * np.pi, len(powers))
    gains = np.sqrt(powers) * np.exp(1j * phases)
    return [Finger(delay, complex(gain)) for delay, gain in zip(THREE_TAP_DELAYS, gains)]


def apply_taps(samples, taps, tail=None):
    """Sum of delayed, weighted copies; the output is longer by the last delay."""
    samples = np.asarray(samples, dtype=np.complex128)
    span = max(tap.delay for tap in taps) if tail is None else tail
    out = np.zeros(len(samples) + span, dtype=np.complex128)
    for tap in taps:
        out[tap.delay:tap.delay + len(samples)] += tap.weight * samples
    return out


def add_noise(samples, noise_var, rng):
    """Complex AWGN of noise_var per sample."""
    scale = np.sqrt(noise_var / 2.0)
    noise = rng.normal(0.0, scale, (len(samples), 2))
    return samples + noise[:, 0] + 1j * noise[:, 1]


# ------------------------------------------------------------------------------
# Analog path with a sample-clock offset
# ------------------------------------------------------------------------------
def _held_pulse_table():
    sigma = math.sqrt(math.log(2.0)) / (2.0 * math.pi * FILTER_3DB_GHZ) / SAMPLE_NS
    offsets = np.arange(-PULSE_LEFT * PULSE_STEPS, PULSE_RIGHT * PULSE_STEPS + 2) / PULSE_STEPS
    scale = sigma * math.sqrt(2.0)
    return np.array([0.5 * (math.erf(t / scale) - math.erf((t - 1.0) / scale)) for t in offsets])


HELD_PULSE = _held_pulse_table()


def held_pulse(offset):
    """Response at offset (samples) to one DAC sample held from 0 to 1."""
    position = (np.asarray(offset, dtype=np.float64) + PULSE_LEFT) * PULSE_STEPS
    inside = (position >= 0) & (position < len(HELD_PULSE) - 1)
    index = np.where(inside, np.floor(position), 0).astype(np.int64)
    fraction = position - index
    value = HELD_PULSE[index] * (1.0 - fraction) + HELD_PULSE[index + 1] * fraction
    return np.where(inside, value, 0.0)


def analog_receive(samples, taps, drift=0.0, step=0.0, tail=64):
    """Received samples of DAC samples through the analog path and taps.

    Tap delays may be fractional. Receive sample m is taken at transmit
    time m / (1 + drift) samples, so the transmitter's sample n arrives at
    receive sample n (1 + drift). step turns the carrier by that many
    radians per receive sample.
    """
    samples = np.asarray(samples, dtype=np.complex128)
    span = max(tap.delay for tap in taps) + tail
    count = int((len(samples) + span) * (1.0 + drift))
    times = np.arange(count) / (1.0 + drift)
    out = np.zeros(count, dtype=np.complex128)
    for tap in taps:
        position = times - tap.delay
        base = np.floor(position).astype(np.int64)
        for lag in range(-PULSE_RIGHT, PULSE_LEFT + 1):
            index = base - lag
            inside = (index >= 0) & (index < len(samples))
            weight = held_pulse(position - index)
            out[inside] += tap.weight * weight[inside] * samples[index[inside]]
    return out * np.exp(1j * step * np.arange(count))
