# ==============================================================================
# channel.py : tapped-delay channel and AWGN for receive models
# ==============================================================================

import dataclasses
import math

import numpy as np

from . import framing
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


# ------------------------------------------------------------------------------
# Two antenna ports
# ------------------------------------------------------------------------------
@dataclasses.dataclass
class AoaPath:
    """One path: delay at port 0 in samples, complex gain, angle from broadside in radians."""
    delay: float
    gain: complex
    theta: float


def port_taps(paths, port, spacing_ratio, carrier_ratio, rf_phase=0.0):
    """Taps of one port, with the carrier phase of each tap's delay.

    Port 1 lies d along +x from port 0, so a path from theta reaches it
    (d / lambda) sin(theta) / f_c earlier, which is that many carrier cycles
    or sin(theta) spacing_ratio / carrier_ratio samples. The baseband of a
    delay tau turns by -2 pi f_c tau.
    """
    taps = []
    for path in paths:
        delay = path.delay - port * spacing_ratio * math.sin(path.theta) / carrier_ratio
        carrier = np.exp(-2j * np.pi * carrier_ratio * delay + 1j * rf_phase)
        taps.append(Finger(delay, complex(path.gain * carrier)))
    return taps


def two_port_receive(samples, paths, spacing_ratio=0.5, carrier_ratio=8.0, rf_phases=(0.0, 0.0),
                     drift=0.0, step=0.0, tail=64):
    """Samples of both ports through the analog path, before the antenna switch."""
    span = max(path.delay for path in paths) + tail
    received = []
    for port in (0, 1):
        taps = port_taps(paths, port, spacing_ratio, carrier_ratio, rf_phases[port])
        received.append(analog_receive(samples, taps, drift, step,
                                       tail=span - max(tap.delay for tap in taps)))
    count = min(len(part) for part in received)
    return received[0][:count], received[1][:count]


def switch_schedule(count, sfd_index, n_seg, ant_sel, segment_ports, lead=512, latency=0):
    """Port of every sample behind the receiver's antenna switch.

    The frame's port holds until the switch for the first segment whose
    port differs from the one before it, which acts from sample
    x_s - lead + latency on; latency is the delay from the swap request to
    the first sample of the new port.
    """
    ports = np.full(count, ant_sel, dtype=np.int64)
    previous = ant_sel
    for segment, port in enumerate(segment_ports):
        if port == previous:
            continue
        start = (sfd_index + framing.STS_GAP_SAMPLES + framing.STS_SEGMENT_SAMPLES * segment
                 - lead + latency)
        ports[max(start, 0):] = port
        previous = port
    return ports


def switch_ports(port0, port1, ports, settle=0):
    """One receive stream from the two ports, with a linear change over settle samples."""
    ports = np.asarray(ports)
    weight = ports.astype(np.float64)
    if settle > 0:
        changes = np.flatnonzero(np.diff(ports)) + 1
        ramp = np.arange(1, settle + 1) / (settle + 1)
        for change in changes:
            end = min(change + settle, len(ports))
            if ports[change]:
                weight[change:end] = ramp[:end - change]
            else:
                weight[change:end] = 1.0 - ramp[:end - change]
    return (1.0 - weight) * port0[:len(ports)] + weight * port1[:len(ports)]
