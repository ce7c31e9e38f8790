#!/usr/bin/env python3
# ==============================================================================
# mub_fp_bias_gen.py : writes the first-path bias-correction tables
# ==============================================================================
"""Write mub_fp_bias_pkg.sv.

Pulse model: each chip is held by the DAC for two samples, and the analog
path is a Gaussian low-pass with its -3 dB point at 250 MHz. A single path
then gives the correlation magnitudes y[n] = |h(n - tau)| with
h(x) = p(x + 0.5), where p(t) is the held chip seen through the filter and
t counts samples from the start of the hold. The plateau point x = 0 lies
half a sample after that start. For a local maximum at bin m and
tau = m + delta, delta in (-1, 0], the ratio r = y[m+1] / (y[m-1] + y[m+1])
rises with delta. Entry i of BIAS_TABLE holds round(-64 delta) for
r = (i + 0.5) / 256, held at 64 or 0 where r lies outside the cell's range.

SPREAD_TABLE corrects a path that moved during the estimate. Its positions
are taken as spread evenly over W samples, from tau to tau + W in the
direction of the drift, with the last share F of them moved back by one
sample by a bin step. The entry for (drift sign, W in 1/8 sample, F in
quarters, lag level) is the mean over the sample fraction of
64 (mean position - interpolated position), rounded, for the frames whose
BIAS_TABLE lag (mod 64) falls in that level of two units. The first-path
search of the unit description is applied to the noise-free bins. Levels
that no frame reaches take the value of the nearest level reached.
"""

import math
from pathlib import Path

import numpy as np

ENTRIES = 256
SCALE = 64
SAMPLE_NS = 1.0 / 0.9984
CUTOFF_GHZ = 0.25
HOLD_SAMPLES = 2.0
SIGMA = math.sqrt(math.log(2.0)) / (2.0 * math.pi * CUTOFF_GHZ) / SAMPLE_NS
OUT = Path(__file__).with_name("mub_fp_bias_pkg.sv")

SPREAD_WIDTHS = 13
SPREAD_ROWS = 16
SPREAD_SHARES = 4
SPREAD_LAGS = 32
SPREAD_BITS = 6
RAMP_POINTS = 64
FRACTIONS = 512
BINS = np.arange(-6, 7)


def held_chip(t):
    scale = SIGMA * math.sqrt(2.0)
    return 0.5 * (math.erf(t / scale) - math.erf((t - HOLD_SAMPLES) / scale))


def shape(x):
    return abs(held_chip(x + 0.5))


def ratio(delta):
    before = shape(-1.0 - delta)
    after = shape(1.0 - delta)
    return after / (before + after)


def solve(target):
    low, high = -1.0, 0.0
    for _ in range(60):
        mid = 0.5 * (low + high)
        if ratio(mid) < target:
            low = mid
        else:
            high = mid
    return 0.5 * (low + high)


# ------------------------------------------------------------------------------
# Spread path
# ------------------------------------------------------------------------------
GRID_STEP = 1.0 / 4096
GRID = np.arange(-12.0, 12.0 + GRID_STEP, GRID_STEP)
GRID_SHAPE = np.array([shape(x) for x in GRID])


def search(mags, bias):
    """Local maximum bin and table lag, as in the unit's first-path search."""
    thr = mags.max() / 4.0
    first = next(i for i in range(len(mags) - 1) if mags[i] + mags[i + 1] > 2.25 * thr)
    peak = next(i for i in range(first, len(mags) - 1) if mags[i] >= mags[i + 1])
    level = math.floor(256 * mags[peak + 1] / (mags[peak - 1] + mags[peak + 1]))
    return peak, bias[min(level, ENTRIES - 1)]


def spread_row(sign, width, share, bias):
    points = (np.arange(RAMP_POINTS) + 0.5) / RAMP_POINTS
    stepped = points >= 1.0 - share - 1e-9 if share > 0 else np.zeros(RAMP_POINTS, bool)
    spread = sign * (width * points - stepped)
    sums = {}
    for fraction in (np.arange(FRACTIONS) + 0.5) / FRACTIONS:
        offsets = BINS[:, None] - fraction - spread[None, :]
        mags = np.interp(offsets, GRID, GRID_SHAPE).sum(axis=1)
        peak, lag = search(mags, bias)
        error = SCALE * (fraction + spread.mean() - (BINS[peak] - lag / SCALE))
        sums.setdefault((lag % SCALE) // 2, []).append(error)
    reached = sorted(sums)
    row = []
    for level in range(SPREAD_LAGS):
        nearest = min(reached, key=lambda item: (abs(item - level), item))
        row.append(int(round(float(np.mean(sums[nearest])))))
    return row


def spread_table(bias):
    table = {}
    for side, sign in enumerate((1.0, -1.0)):
        for width in range(SPREAD_WIDTHS):
            for share in range(SPREAD_SHARES):
                if width == 0 and share == 0:
                    row = [0] * SPREAD_LAGS
                else:
                    row = spread_row(sign, width / 8.0, share / SPREAD_SHARES, bias)
                limit = 1 << (SPREAD_BITS - 1)
                if any(not -limit <= value < limit for value in row):
                    raise SystemExit(f"spread entry out of range at {side} {width} {share}")
                table[(side, width, share)] = row
    return table


# ------------------------------------------------------------------------------
# Package
# ------------------------------------------------------------------------------
def main():
    samples = [ratio(-1.0 + k / 1000.0) for k in range(1001)]
    if any(b <= a for a, b in zip(samples, samples[1:])):
        raise SystemExit("ratio is not monotonic over the cell")
    values = [round(-SCALE * solve((i + 0.5) / ENTRIES)) for i in range(ENTRIES)]
    values = [min(SCALE, max(0, value)) for value in values]
    spread = spread_table(values)

    rows = [f"      7'd{v}" for v in values]
    blocks = []
    for side in range(2):
        widths = []
        for width in range(SPREAD_ROWS):
            shares = []
            for share in range(SPREAD_SHARES):
                row = spread.get((side, width, share), [0] * SPREAD_LAGS)
                entries = ", ".join(f"{v:3d}" for v in row)
                shares.append(f"          '{{{entries}}}")
            widths.append("        '{\n" + ",\n".join(shares) + "\n        }")
        blocks.append("      '{\n" + ",\n".join(widths) + "\n      }")

    text = "\n".join([
        "// " + "=" * 77,
        "// mub_fp_bias_pkg.sv : first-path bias-correction tables",
        "// " + "=" * 77,
        "// Generated by mub_fp_bias_gen.py. Edit the generator, not this file.",
        "",
        "package mub_fp_bias_pkg;",
        "",
        f"  localparam int BIAS_ENTRIES = {ENTRIES};",
        f"  localparam int SPREAD_WIDTHS = {SPREAD_WIDTHS};",
        f"  localparam int SPREAD_ROWS = {SPREAD_ROWS};",
        f"  localparam int SPREAD_SHARES = {SPREAD_SHARES};",
        f"  localparam int SPREAD_LAGS = {SPREAD_LAGS};",
        "",
        "  // Sub-bin lag of the first path behind its local maximum, 1/64 sample",
        "  localparam logic [6:0] BIAS_TABLE[BIAS_ENTRIES] = '{",
        ",\n".join(rows),
        "  };",
        "",
        "  // Timestamp correction of a spread path, 1/64 sample, indexed by drift",
        "  // sign (0 for positive), spread width, stepped share and lag level.",
        "  // Widths from SPREAD_WIDTHS on are zero, so every 4-bit index is defined.",
        f"  localparam logic signed [{SPREAD_BITS - 1}:0] SPREAD_TABLE"
        "[2][SPREAD_ROWS][SPREAD_SHARES][SPREAD_LAGS] = '{",
        ",\n".join(blocks),
        "  };",
        "",
        "endpackage",
        "",
    ])
    OUT.write_text(text)


if __name__ == "__main__":
    main()
