#!/usr/bin/env python3
# ==============================================================================
# rake_floor.py : interference floor of an ideal RAKE on the unit-test channels
# ==============================================================================
"""Print the symbol error floor that the RAKE unit test's channels leave.

The model is written from the air interface alone: MCIDS blocks with pilots,
chips held for two samples, paths with integer delays and a sampling drift,
fingers on the chip's second sample that slip by whole samples as the drift
passes half a sample, and maximal-ratio combining with the true taps. Symbols
are scaled by the mean pilot gain of the frame, so the result is the floor of
the channel itself, with no tracking error.
"""

import argparse

import numpy as np

BLOCKS = 48
PRE_SAMPLES = 4096
PILOTS = [0, 4, 8, 12]
DATA = [m for m in range(16) if m % 4]
HADAMARD = np.array([[(-1) ** bin(j & m).count("1") for m in range(16)]
                     for j in range(16)])

CHANNELS = {
    "three_path": [(0, 1.0), (-6, 0.5 * np.exp(1j * 1.0)), (11, 0.6 * np.exp(-2j))],
    "late_path": [(0, 1.0), (-6, 0.5 * np.exp(1j * 1.0)), (600, 0.2 * np.exp(-2j))],
}


def floor(paths, drift, seed):
    rng = np.random.default_rng(seed)
    q = rng.integers(-20, 21, (BLOCKS, 16)) + 1j * rng.integers(-20, 21, (BLOCKS, 16))
    q[:, PILOTS] = [10, -10, 10, -10]
    chips = np.zeros(BLOCKS * 256, complex)
    for b in range(BLOCKS):
        for j in range(16):
            chips[b * 256 + 16 * j:b * 256 + 16 * j + 16] = HADAMARD[j] * q[b]
    tx = np.repeat(chips, 2)
    pre = np.repeat(rng.choice([-10.0, 10.0], PRE_SAMPLES // 2), 2)

    first = -PRE_SAMPLES - 2000
    n = np.arange(first, len(tx) + 2000)
    rx = np.zeros(len(n), complex)
    for delay, gain in paths:
        k = np.floor((n - delay) / (1.0 + drift)).astype(int)
        value = np.zeros(len(n), complex)
        body = (k >= 0) & (k < len(tx))
        value[body] = tx[k[body]]
        head = (k >= -PRE_SAMPLES) & (k < 0)
        value[head] = pre[k[head] + PRE_SAMPLES]
        rx += gain * value

    est = np.zeros((BLOCKS, 16), complex)
    for delay, gain in paths:
        for b in range(BLOCKS):
            for m in range(16):
                chip = b * 256 + 16 * np.arange(16) + m
                pos = delay + 2 * chip + 1
                slip = np.floor(pos * drift + 0.5).astype(int)
                est[b, m] += np.conj(gain) * np.sum(HADAMARD[:, m] * rx[pos + slip - first])
    pilot_gain = np.mean(est[:, PILOTS] @ np.array([1, -1, 1, -1])) / 40.0
    err = np.abs(est[:, DATA] / pilot_gain - q[:, DATA])
    return np.sqrt(np.mean(err ** 2)), err.max()


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seeds", type=int, default=5)
    args = parser.parse_args()
    for name, drift in (("three_path", 0.0), ("three_path", 100e-6), ("late_path", 80e-6)):
        results = [floor(CHANNELS[name], drift, seed) for seed in range(1, args.seeds + 1)]
        rms = max(r[0] for r in results)
        peak = max(r[1] for r in results)
        print(f"{name:11s} drift {drift * 1e6:5.0f} ppm: rms {rms:.2f}, peak {peak:.2f}"
              f" (worst of {args.seeds} seeds)")


if __name__ == "__main__":
    main()
