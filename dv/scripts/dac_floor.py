#!/usr/bin/env python3
# ==============================================================================
# dac_floor.py : rate-5 frame errors from the DAC alone
# ==============================================================================
"""Frame error rate of rate code 5 from the transmitter's DAC alone.

Random payload sections of 1,500-octet frames are mapped, spread by the
codeset and scaled to the DAC as the air interface specification, section
7.3, gives, with the scale G_1 of the command line in place of 40. An ideal
receiver then inverts the codeset exactly (C^T / 64) and decides every rail
on the nearest 64-QAM level, so the only errors are the DAC's rounding and
its saturation at +-31. The two are also applied alone. A frame fails when
any of its payload or CRC-32 symbols is wrong.
"""

import argparse
import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from mub_model.codes import CCDM_SIZE, codeset_matrix  # noqa: E402
from mub_model.mapping import RATES, map_bits  # noqa: E402
from mub_model.tx import DAC_LIMIT  # noqa: E402

RATE = RATES[5]
PAYLOAD_BITS = 8 * 1500 + 32
BLOCKS = -(-PAYLOAD_BITS // RATE.bits_per_block)
SYMBOLS = -(-PAYLOAD_BITS // RATE.bits_per_symbol)
LEVELS = np.array([-138, -99, -59, -20, 20, 59, 99, 138], dtype=np.float64)
VARIANTS = ("round and clip", "round only", "clip only")


def dac(y, gain, variant):
    scaled = y * gain / 4096.0
    if variant != "clip only":
        scaled = np.floor(scaled + 0.5)
    if variant != "round only":
        scaled = np.clip(scaled, -DAC_LIMIT, DAC_LIMIT)
    return scaled


def decide(values):
    """Nearest level of every rail value."""
    thresholds = (LEVELS[1:] + LEVELS[:-1]) / 2.0
    return LEVELS[np.searchsorted(thresholds, values)]


def failed_frames(rng, frames, gain, variants):
    """Failed frames per variant over one batch of random frames."""
    matrix = codeset_matrix().astype(np.float64)
    bits = rng.integers(0, 2, frames * BLOCKS * RATE.bits_per_block, dtype=np.uint8)
    re, im = map_bits(bits, RATE.bits_per_symbol)
    failed = {}
    for variant in variants:
        wrong = np.zeros(frames, dtype=bool)
        for rail in (re, im):
            sent = np.asarray(rail, dtype=np.float64).reshape(frames * BLOCKS, CCDM_SIZE)
            y = sent @ matrix.T
            back = dac(y, gain, variant) @ matrix / 64.0 * 4096.0 / gain
            errors = decide(back) != sent
            errors = errors.reshape(frames, BLOCKS * CCDM_SIZE)[:, :SYMBOLS]
            wrong |= errors.any(axis=1)
        failed[variant] = int(np.count_nonzero(wrong))
    return failed


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--frames", type=int, default=20000, help="frames per scale")
    parser.add_argument("--gains", default="32,36,40,44,48",
                        help="DAC scales G_1 to try (40 is the specification's)")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--batch", type=int, default=2000, help="frames per batch")
    args = parser.parse_args(argv)

    print(f"rate code 5, {PAYLOAD_BITS} payload and CRC bits, {BLOCKS} blocks, "
          f"{args.frames} frames per scale")
    print(f"  {'G_1':>4}  " + "  ".join(f"{variant:>24s}" for variant in VARIANTS))
    for gain in (int(text) for text in args.gains.split(",")):
        rng = np.random.default_rng([args.seed, gain])
        totals = dict.fromkeys(VARIANTS, 0)
        done = 0
        while done < args.frames:
            count = min(args.batch, args.frames - done)
            for variant, failed in failed_frames(rng, count, gain, VARIANTS).items():
                totals[variant] += failed
            done += count
        cells = []
        for variant in VARIANTS:
            failed = totals[variant]
            text = f"{failed} ({failed / done:.1e})" if failed else f"0 (< {3.0 / done:.0e})"
            cells.append(f"{text:>24s}")
        print(f"  {gain:4d}  " + "  ".join(cells))
    return 0


if __name__ == "__main__":
    sys.exit(main())
