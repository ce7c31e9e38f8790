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

With --chain the DAC samples also pass the testbench's analog path (held
samples through the Gaussian filter, one path at a random fractional delay
and phase), the amplifier gain and the 6-bit ADC (rounding, clipping at
-32 and +31). The receiver then knows the path exactly, combines the
samples of each chip with maximal-ratio weights and despreads the MCIDS
blocks, so the errors are those of the converters and of the pulse's
inter-chip interference. Because few frames fail, the chain also counts
near misses, frames in which some rail value lies within a tenth of the
half level spacing (about 2 of the scale of 128) of a decision threshold.
"""

import argparse
import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from mub_model.channel import held_pulse  # noqa: E402
from mub_model.codes import CCDM_SIZE, MCIDS_SIZE, codeset_matrix, hadamard  # noqa: E402
from mub_model.mapping import RATES, map_bits  # noqa: E402
from mub_model.tx import (DAC_LIMIT, DATA_POSITIONS, MCIDS_PER_BLOCK, insert_pilots,  # noqa: E402
                          mcids_spread)

RATE = RATES[5]
PAYLOAD_BITS = 8 * 1500 + 32
BLOCKS = -(-PAYLOAD_BITS // RATE.bits_per_block)
SYMBOLS = -(-PAYLOAD_BITS // RATE.bits_per_symbol)
LEVELS = np.array([-138, -99, -59, -20, 20, 59, 99, 138], dtype=np.float64)
VARIANTS = ("round and clip", "round only", "clip only")
ADC_LOW, ADC_HIGH = -32, 31
LAGS = np.arange(-3, 6)


def dac(y, gain, variant):
    scaled = y * gain / 4096.0
    if variant != "clip only":
        scaled = np.floor(scaled + 0.5)
    if variant != "round only":
        scaled = np.clip(scaled, -DAC_LIMIT, DAC_LIMIT)
    return scaled


THRESHOLDS = (LEVELS[1:] + LEVELS[:-1]) / 2.0
NEAR_MISS = 0.1 * 19.5


def decide(values):
    """Nearest level of every rail value."""
    return LEVELS[np.searchsorted(THRESHOLDS, values)]


def threshold_distance(values):
    """Distance of every rail value from its nearest decision threshold."""
    return np.min(np.abs(values[..., None] - THRESHOLDS), axis=-1)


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


def adc(samples):
    return (np.clip(np.rint(samples.real), ADC_LOW, ADC_HIGH)
            + 1j * np.clip(np.rint(samples.imag), ADC_LOW, ADC_HIGH))


def chain_frame(rng, v, gain_db):
    """DAC outputs v (blocks, 96) of one frame through the analog path and ADC.

    Returns the receiver's estimates of v.
    """
    blocks = v.shape[0]
    chips = mcids_spread(insert_pilots(v))
    samples = np.repeat(chips, 2)

    # Path at a random fraction of a sample and a random phase
    delay = rng.uniform()
    phase = np.exp(2j * np.pi * rng.uniform())
    amplitude = 10.0 ** (gain_db / 20.0) * phase
    kernel = held_pulse(np.arange(-3, 5) - delay)
    received = amplitude * np.convolve(samples, kernel)[3:3 + len(samples)]
    received = adc(received)

    # Maximal-ratio combining over the lags of one chip
    weights = amplitude * (held_pulse(LAGS - delay) + held_pulse(LAGS - 1 - delay))
    padded = np.concatenate([np.zeros(8), received, np.zeros(8)])
    starts = 2 * np.arange(len(chips)) + 8
    combined = sum(np.conj(w) * padded[starts + lag] for w, lag in zip(weights, LAGS))
    combined /= np.sum(np.abs(weights) ** 2)

    # MCIDS despreading
    rows = combined.reshape(blocks, MCIDS_PER_BLOCK, MCIDS_SIZE, MCIDS_SIZE)
    q = (rows * hadamard()).sum(axis=2) / MCIDS_SIZE
    return q[:, :, list(DATA_POSITIONS)].reshape(blocks, CCDM_SIZE)


def chain_failed(rng, frames, gain, gain_db):
    """Failed frames and near misses of the whole converter chain."""
    matrix = codeset_matrix().astype(np.float64)
    failed = near = 0
    for _ in range(frames):
        bits = rng.integers(0, 2, BLOCKS * RATE.bits_per_block, dtype=np.uint8)
        re, im = map_bits(bits, RATE.bits_per_symbol)
        sent_re = np.asarray(re, dtype=np.float64).reshape(BLOCKS, CCDM_SIZE)
        sent_im = np.asarray(im, dtype=np.float64).reshape(BLOCKS, CCDM_SIZE)
        v = (dac(sent_re @ matrix.T, gain, VARIANTS[0])
             + 1j * dac(sent_im @ matrix.T, gain, VARIANTS[0]))
        back = chain_frame(rng, v, gain_db) @ matrix / 64.0 * 4096.0 / gain
        wrong = ((decide(back.real) != sent_re) | (decide(back.imag) != sent_im))
        failed += int(wrong.reshape(-1)[:SYMBOLS].any())
        closest = np.minimum(threshold_distance(back.real), threshold_distance(back.imag))
        near += int(closest.reshape(-1)[:SYMBOLS].min() < NEAR_MISS)
    return failed, near


def run_chain(args):
    amplifier = [float(text) for text in args.amp_db.split(",")]
    print(f"rate code 5, DAC, analog path and ADC, {args.frames} frames per setting")
    print("  failed frames and near misses (a rail within 0.1 of the half spacing of a threshold)")
    print(f"  {'G_1':>4}  " + "  ".join(f"{f'amplifier {db:+.0f} dB':>24s}" for db in amplifier))
    for gain in (int(text) for text in args.gains.split(",")):
        cells = []
        for gain_db in amplifier:
            rng = np.random.default_rng([args.seed, gain, round(10 * gain_db) + 1000])
            failed, near = chain_failed(rng, args.frames, gain, gain_db)
            text = f"{failed} failed, {near} near"
            cells.append(f"{text:>24s}")
        print(f"  {gain:4d}  " + "  ".join(cells))
    return 0


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--frames", type=int, default=20000, help="frames per scale")
    parser.add_argument("--gains", default="32,36,40,44,48",
                        help="DAC scales G_1 to try (40 is the specification's)")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--batch", type=int, default=2000, help="frames per batch")
    parser.add_argument("--chain", action="store_true",
                        help="add the analog path, amplifier and ADC")
    parser.add_argument("--amp-db", default="0,3",
                        help="amplifier gains in dB of the chain (3 dB in tb_targets without "
                             "noise)")
    args = parser.parse_args(argv)
    if args.chain:
        return run_chain(args)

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
