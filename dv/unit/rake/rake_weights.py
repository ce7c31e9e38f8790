#!/usr/bin/env python3
# ==============================================================================
# rake_weights.py : RAKE weights over a slip cycle on the unit-test channels
# ==============================================================================
"""Print what the RAKE's weight rule does over one slip cycle.

The channel is that of the unit test's slip_gain cases, written from the
testbench's description: chips of two held samples through a Gaussian
low-pass of -3 dB at 250 MHz, three paths of 0, -3 and -6 dB at 0, 3 and
8 samples, and the 16 strongest taps above 2 % of the peak at the offset
where the estimate measured them. For a path offset d from those taps it
compares fixed weights (the taps) with the interpolated weights of the
RAKE description, section 4.1, and prints for each rule the step of the
combined gain at a slip, the spread of the gain over the cycle, the spread
of the gain over the square root of the weights' energy, and the combining
loss against all the signal energy of the channel. With --linear it takes
the channel of the other band-limited cases instead, one path whose
received samples interpolate linearly between the held DAC samples.
"""

import argparse
from math import erf, log, pi, sqrt

import numpy as np

SIGMA = sqrt(log(2.0)) / (2.0 * pi * 0.25) * 0.9984
PATHS = [(0, 1.0), (3, 10 ** (-3 / 20) * np.exp(1j)), (8, 10 ** (-6 / 20) * np.exp(-2j))]


def chip(p):
    scale = SIGMA * sqrt(2.0)
    return 0.5 * (erf(p / scale) - erf((p - 2.0) / scale))


def chip_linear(p):
    return max(0.0, min(1.0, 1.0 + p, 2.0 - p))


def channel(frac, linear):
    if linear:
        return lambda p: chip_linear(p - frac)
    return lambda p: sum(g * chip(p - delay - frac) for delay, g in PATHS)


def fingers(h):
    taps = {b: h(float(b)) for b in range(-8, 32)}
    peak = max(abs(t) for t in taps.values())
    best = sorted(taps, key=lambda b: -abs(taps[b]))[:16]
    return {b: taps[b] / peak for b in best if abs(taps[b]) > 0.02 * peak}


def weights(taps, d, rule):
    out = {}
    for b, h in taps.items():
        early, late = taps.get(b - 1), taps.get(b + 1)
        if rule == "fixed" or (early is None and late is None):
            out[b] = h
            continue
        side = early if d >= 0 else late
        n = -h if side is None else side
        out[b] = h + abs(d) * (n - h)
    return out


def cycle(h, taps, rule, points=81):
    gains, ratios, losses = [], [], []
    for d in np.linspace(-0.5, 0.5, points):
        w = weights(taps, d, rule)
        s = {b: h(b - d) for b in taps}
        gain = abs(sum(np.conj(w[b]) * s[b] for b in taps))
        energy = sum(abs(w[b]) ** 2 for b in taps)
        gains.append(gain)
        ratios.append(gain / sqrt(energy))
        full = sum(abs(h(b - d)) ** 2 for b in range(-16, 40))
        losses.append(10 * np.log10(gain ** 2 / energy / full))
    step = gains[0] / gains[-1] - 1.0
    return step, gains, ratios, losses


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--fracs", type=float, nargs="*", default=[0.3, 0.7])
    parser.add_argument("--linear", action="store_true")
    args = parser.parse_args()
    for frac in args.fracs:
        h = channel(frac, args.linear)
        taps = fingers(h)
        for rule in ("fixed", "interpolated"):
            step, gains, ratios, losses = cycle(h, taps, rule)
            print(f"path {frac:.1f} sample past the grid, {len(taps)} fingers, {rule:12s}: "
                  f"step at a slip {100 * step:+.2f} %, gain spread "
                  f"{100 * (max(gains) / min(gains) - 1):.1f} %, gain over root of energy "
                  f"{100 * (max(ratios) / min(ratios) - 1):.1f} %, combining loss mean "
                  f"{-np.mean(losses):.2f} dB, worst {-min(losses):.2f} dB")


if __name__ == "__main__":
    main()
