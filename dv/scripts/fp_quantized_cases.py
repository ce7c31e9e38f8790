#!/usr/bin/env python3
# ==============================================================================
# fp_quantized_cases.py : estimates of a noise-free path through the ADC
# ==============================================================================
"""Channel estimates of one path without noise, quantized by the 6-bit ADC.

The preamble of the reference model (dv/model) passes through the analog
path of mub_model.channel at a fractional delay and a carrier phase, is
rounded to ADC steps (round half up, -32 to +31), has an integer DC
estimate in quarter steps subtracted at four units per ADC step, and is
correlated with the Golay pair one sample per chip. N_cir pairs are placed
and summed as mub_cir does (its description, section 2) and each bin is
reduced to the magnitude estimate of its section 4. The DC estimate is the
rounded mean of the quarter-step samples plus -1, 0 or +1 per rail, which
covers the integers next to the mean where the leaky loop of the front end
can hold it. The NCO is left at zero.

cases      writes one line per frame: the plateau position tau of the path
           in millionths of a bin (the pulse model of the first-path
           description, section 2), peak_bin, the noise floor (mean magnitude of bins 0 to 127,
           rounded down) and the 130 magnitudes of bins peak_bin - 128 to
           peak_bin + 1.
sidelobes  prints, over random frames, the largest sum of two adjacent
           bins ahead of the path, relative to the peak magnitude, among the
           pairs from which the search of the first-path description would
           climb to a local maximum other than the path's.
"""

import argparse
import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from mub_model import channel, codes, rx_float  # noqa: E402

# ------------------------------------------------------------------------------
# Frame
# ------------------------------------------------------------------------------
N_REP = 16
N_CIR = 8
FIRST_PAIR = 4
PAIR_SAMPLES = 4 * codes.GOLAY_LENGTH
LEAD = 64
ADC_MIN = -32
ADC_MAX = 31
WINDOW = 128


def preamble_samples(pairs):
    chips = codes.preamble_chips(N_REP)[:2 * codes.GOLAY_LENGTH * pairs]
    return np.repeat(10.0 * chips, 2).astype(np.complex128)


PREAMBLE = preamble_samples(FIRST_PAIR + N_CIR + 2)


def magnitude(bins):
    x = np.abs(np.rint(bins.real)).astype(np.int64)
    y = np.abs(np.rint(bins.imag)).astype(np.int64)
    hi = np.maximum(x, y)
    lo = np.minimum(x, y)
    return np.maximum(hi, hi - hi // 8 + lo // 2)


def estimate(delay, phase, gain, dc_shift, quantize=True):
    """Magnitudes of the 1,024 bins and the plateau position of the path in bins."""
    taps = [rx_float.Finger(LEAD + delay, complex(gain * np.exp(1j * phase)))]
    received = channel.analog_receive(PREAMBLE, taps)
    if quantize:
        rails = []
        for rail, shift in zip((received.real, received.imag), dc_shift):
            adc = np.clip(np.floor(rail + 0.5), ADC_MIN, ADC_MAX)
            span = adc[PAIR_SAMPLES * (FIRST_PAIR - 2):PAIR_SAMPLES * FIRST_PAIR]
            dc = int(np.floor(4.0 * span.mean() + 0.5)) + shift
            rails.append(4.0 * adc - dc)
        samples = rails[0] + 1j * rails[1]
    else:
        samples = 4.0 * received
    corr_a, corr_b = rx_float.golay_correlations(samples)

    whole = int(math.floor(LEAD + delay))
    bins = np.zeros(1024, dtype=np.complex128)
    for n in range(N_CIR):
        pair = FIRST_PAIR + n
        sign = 1 if pair % 2 == 0 else -1
        index = PAIR_SAMPLES * pair + whole - 256 + np.arange(1024)
        bins += corr_a[index] + sign * corr_b[index + PAIR_SAMPLES // 2]
    tau = 256.0 + LEAD + delay - whole + 0.5
    return magnitude(bins), tau


def random_frame(rng, gain_low, gain_high):
    delay = rng.uniform(0.0, 1.0)
    phase = rng.uniform(0.0, 2.0 * math.pi)
    gain = rng.uniform(gain_low, gain_high)
    dc_shift = (int(rng.integers(-1, 2)), int(rng.integers(-1, 2)))
    return delay, phase, gain, dc_shift


# ------------------------------------------------------------------------------
# Search of the first-path description, section 2
# ------------------------------------------------------------------------------
def window(mags):
    peak_bin = int(np.argmax(mags))
    ext = np.zeros(WINDOW + 2, dtype=np.int64)
    ext[:] = mags[peak_bin - WINDOW:peak_bin + 2]
    return peak_bin, ext


def climb(ext, start):
    k = start
    while ext[k] < ext[k + 1]:
        k += 1
    return k


def critical_pair(mags, tau, fp_window):
    """Largest pair ratio ahead of the path whose climb misses the path's maximum."""
    peak_bin, ext = window(mags)
    worst = 0.0
    where = 0.0
    for start in range(WINDOW - fp_window, WINDOW):
        found = peak_bin - WINDOW + climb(ext, start)
        if abs(found - tau) <= 1.5:
            break
        ratio = (ext[start] + ext[start + 1]) / ext[WINDOW]
        if ratio > worst:
            worst = ratio
            where = peak_bin - WINDOW + start - tau
    return worst, where


# ------------------------------------------------------------------------------
# Commands
# ------------------------------------------------------------------------------
def write_cases(args):
    rng = np.random.default_rng(args.seed)
    lines = [
        "# written by dv/scripts/fp_quantized_cases.py cases --seed %d --frames %d"
        " --gain %.2f %.2f" % (args.seed, args.frames, args.gain[0], args.gain[1]),
        "# from the reference model dv/model; do not edit",
        "# tau_millionths peak_bin noise mag[peak_bin - 128] ... mag[peak_bin + 1]",
    ]
    for _ in range(args.frames):
        delay, phase, gain, dc_shift = random_frame(rng, *args.gain)
        mags, tau = estimate(delay, phase, gain, dc_shift, quantize=not args.ideal)
        peak_bin, ext = window(mags)
        noise = int(mags[:128].sum()) >> 7
        lines.append("%d %d %d %s" % (round(tau * 1e6), peak_bin, noise, " ".join(str(int(v)) for v in ext)))
    Path(args.out).parent.mkdir(parents=True, exist_ok=True)
    Path(args.out).write_text("\n".join(lines) + "\n")


def survey_sidelobes(args):
    rng = np.random.default_rng(args.seed)
    worst = 0.0
    hits = 0
    for _ in range(args.frames):
        delay, phase, gain, dc_shift = random_frame(rng, *args.gain)
        mags, tau = estimate(delay, phase, gain, dc_shift)
        ratio, where = critical_pair(mags, tau, args.window)
        hits += ratio > 0.0
        if ratio > worst:
            worst = ratio
            print("delay %.3f phase %.3f gain %.3f dc %+d %+d: pair %.5f of the peak at %+.2f bins"
                  % (delay, phase, gain, dc_shift[0], dc_shift[1], ratio, where))
    print("frames %d, with a critical pair %d, largest pair %.5f of the peak"
          % (args.frames, hits, worst))


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    commands = parser.add_subparsers(dest="command", required=True)
    cases = commands.add_parser("cases")
    cases.add_argument("--out", required=True)
    cases.add_argument("--ideal", action="store_true", help="skip the ADC and the DC estimate")
    sidelobes = commands.add_parser("sidelobes")
    sidelobes.add_argument("--window", type=int, default=64)
    for command in (cases, sidelobes):
        command.add_argument("--seed", type=int, default=1)
        command.add_argument("--frames", type=int, default=48)
        command.add_argument("--gain", type=float, nargs=2, default=(0.8, 1.2),
                             help="range of the path gain, 1.0 being 10 ADC steps")
    args = parser.parse_args()
    if args.command == "cases":
        write_cases(args)
    else:
        survey_sidelobes(args)


if __name__ == "__main__":
    main()
