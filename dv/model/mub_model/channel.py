# ==============================================================================
# channel.py : tapped-delay channel and AWGN for receive models
# ==============================================================================

import numpy as np

from .rx_float import Finger

# Three-tap profile: delay in samples, power in dB
THREE_TAP_DELAYS = (0, 3, 8)
THREE_TAP_POWERS_DB = (0.0, -3.0, -6.0)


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
