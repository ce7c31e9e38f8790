#!/usr/bin/env python3
# ==============================================================================
# fp_quantized_cases.py : channel estimates of paths through the ADC
# ==============================================================================
"""Channel estimates of paths through the analog path and the 6-bit ADC.

The preamble of the reference model (dv/model) passes through the analog
path of mub_model.channel at a fractional delay and a carrier phase, is
rounded to ADC steps (round half up, -32 to +31), has an integer DC
estimate in quarter steps subtracted at four units per ADC step, and is
correlated with the Golay pair one sample per chip. N_cir pairs are placed
and summed as mub_cir does (its description, section 2) and each bin is
reduced to the magnitude estimate of its section 4. The DC estimate is the
rounded mean of the quarter-step samples plus -1, 0 or +1 per rail, which
covers the integers next to the mean where the leaky loop of the front end
can hold it. The NCO is left at zero. A path's level is its gain times 10
ADC steps, the amplitude of a chip at the DAC.

cases      writes one line per frame: the plateau position tau of the path
           in millionths of a bin (the pulse model of the first-path
           description, section 2), peak_bin, the noise floor (mean magnitude of bins 0 to 127,
           rounded down) and the 130 magnitudes of bins peak_bin - 128 to
           peak_bin + 1.
sidelobes  prints, over random frames, the largest sum of two adjacent
           bins ahead of the path, relative to the peak magnitude, among the
           pairs from which the search of the first-path description would
           climb to a local maximum other than the path's.
weak       writes frames of the same form for two paths, a weak first path
           ahead of the strongest, with complex white noise at a per-sample
           SNR (the strongest path's preamble power at the DAC, 100 g^2, over
           the noise power) added ahead of the ADC. tau is the first path's
           plateau position. Frames take the levels of --below in turn.
weak-pairs prints, over frames of the weak case, the smallest sum of two
           adjacent bins of the first path relative to the peak magnitude,
           the noise term of the threshold relative to the floor from the
           peak, and the frames in which the search, with the floor of
           --shift, climbs to the first path.
levels     runs the AGC loop of the front-end description (section 5) on the
           preamble from a random path loss and prints the levels at which
           the path stands when the estimate starts.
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
DAC_POWER = 100.0

# AGC of the front-end description, section 5, at its reset settings
AGC_TARGET = 128
AGC_BLANK = 20
AGC_WINDOW = 192
AGC_CLIP_LIMIT = 2
AGC_GAIN_MAX = 63
AGC_GAIN_OFFSET_DB = -30.0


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
    return estimate_taps(taps, delay, dc_shift, quantize)


def estimate_taps(taps, delay, dc_shift, quantize=True, noise_var=0.0, rng=None):
    """Magnitudes of the 1,024 bins, placed so that a path at LEAD + delay has
    its plateau position (returned) near bin 256."""
    received = channel.analog_receive(PREAMBLE, taps)
    if noise_var > 0.0:
        received = channel.add_noise(received, noise_var, rng)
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


def noise_var(gain, snr_db):
    return DAC_POWER * gain * gain / 10.0 ** (snr_db / 10.0)


def weak_frame(rng, gain_low, gain_high, below_db, ahead, snr_db):
    """Estimate of a first path below_db under the strongest and ahead samples
    before it, and the first path's plateau position."""
    delay, phase, gain, dc_shift = random_frame(rng, gain_low, gain_high)
    first_phase = rng.uniform(0.0, 2.0 * math.pi)
    first_gain = gain * 10.0 ** (-below_db / 20.0)
    taps = [rx_float.Finger(LEAD + delay - ahead, complex(first_gain * np.exp(1j * first_phase))),
            rx_float.Finger(LEAD + delay, complex(gain * np.exp(1j * phase)))]
    mags, tau = estimate_taps(taps, delay, dc_shift, noise_var=noise_var(gain, snr_db), rng=rng)
    return mags, tau - ahead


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


def thresholds(ext, noise, factor, shift):
    """thr and pthr of the search, factor in 1/16."""
    thr = max((factor * noise) >> 4, int(ext[WINDOW]) >> shift)
    return thr, 2 * thr + (thr >> 2)


def search(ext, noise, factor, fp_window, shift):
    """Window slot of the local maximum that the search climbs to, or None."""
    thr, pthr = thresholds(ext, noise, factor, shift)
    for start in range(WINDOW - fp_window, WINDOW):
        if ext[start] + ext[start + 1] > pthr:
            return climb(ext, start)
    return WINDOW if ext[WINDOW] > thr else None


def first_pair(mags, tau):
    """Largest sum of two adjacent bins over the first path at tau."""
    base = int(math.floor(tau))
    return max(int(mags[i]) + int(mags[i + 1]) for i in range(base - 2, base + 2))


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
    margin = math.inf
    missed = 0
    for _ in range(args.frames):
        delay, phase, gain, dc_shift = random_frame(rng, *args.gain)
        mags, tau = estimate(delay, phase, gain, dc_shift)
        ratio, where = critical_pair(mags, tau, args.window)
        hits += ratio > 0.0
        peak_bin, ext = window(mags)
        noise = int(mags[:128].sum()) >> 7
        if ratio > 0.0:
            _, pthr = thresholds(ext, noise, args.factor, args.shift)
            margin = min(margin, 20.0 * math.log10(pthr / (ratio * ext[WINDOW])))
        k = search(ext, noise, args.factor, args.window, args.shift)
        missed += k is None or abs(peak_bin - WINDOW + k - tau) > 1.5
        if ratio > worst:
            worst = ratio
            print("delay %.3f phase %.3f gain %.3f dc %+d %+d: pair %.5f of the peak at %+.2f bins"
                  % (delay, phase, gain, dc_shift[0], dc_shift[1], ratio, where))
    print("frames %d, with a critical pair %d, largest pair %.5f of the peak, "
          "smallest margin under pthr %.2f dB, timed off the path %d, at shift %d"
          % (args.frames, hits, worst, margin, missed, args.shift))


def write_weak(args):
    rng = np.random.default_rng(args.seed)
    ahead = args.ahead_ns / channel.SAMPLE_NS
    lines = [
        "# written by dv/scripts/fp_quantized_cases.py weak --seed %d --frames %d"
        " --gain %.2f %.2f --snr %g --below %s --ahead-ns %g"
        % (args.seed, args.frames, args.gain[0], args.gain[1], args.snr,
           " ".join("%g" % b for b in args.below), args.ahead_ns),
        "# from the reference model dv/model; do not edit",
        "# tau_millionths peak_bin noise mag[peak_bin - 128] ... mag[peak_bin + 1]",
    ]
    for frame in range(args.frames):
        below = args.below[frame % len(args.below)]
        mags, tau = weak_frame(rng, args.gain[0], args.gain[1], below, ahead, args.snr)
        peak_bin, ext = window(mags)
        noise = int(mags[:128].sum()) >> 7
        lines.append("%d %d %d %s" % (round(tau * 1e6), peak_bin, noise, " ".join(str(int(v)) for v in ext)))
    Path(args.out).parent.mkdir(parents=True, exist_ok=True)
    Path(args.out).write_text("\n".join(lines) + "\n")


def survey_weak(args):
    ahead = args.ahead_ns / channel.SAMPLE_NS
    for snr in args.snr:
        for below in args.below:
            rng = np.random.default_rng(args.seed)
            pairs = []
            ratios = []
            found = 0
            for _ in range(args.frames):
                mags, tau = weak_frame(rng, args.gain[0], args.gain[1], below, ahead, snr)
                peak_bin, ext = window(mags)
                noise = int(mags[:128].sum()) >> 7
                pairs.append(first_pair(mags, tau) / ext[WINDOW])
                ratios.append(((args.factor * noise) >> 4) / (int(ext[WINDOW]) >> args.shift))
                k = search(ext, noise, args.factor, args.window, args.shift)
                found += k is not None and abs(peak_bin - WINDOW + k - tau) <= 1.5
            pthr = 2.25 / 2 ** args.shift
            print("snr %5.1f dB, first path %4.1f dB under: smallest first pair %.4f of the peak"
                  " (%.2f dB over %.4f), noise term over floor median %.3f max %.3f,"
                  " first path found in %d of %d at shift %d"
                  % (snr, below, min(pairs), 20.0 * math.log10(min(pairs) / pthr), pthr,
                     float(np.median(ratios)), max(ratios), found, args.frames, args.shift))


# ------------------------------------------------------------------------------
# AGC levels
# ------------------------------------------------------------------------------
def adc_window(samples, gain):
    """Power sum and clipped rail count of one AGC window at a linear gain."""
    rails = np.clip(np.floor(np.concatenate((samples.real, samples.imag)) * gain + 0.5),
                    ADC_MIN, ADC_MAX)
    clipped = int(np.count_nonzero((rails == ADC_MIN) | (rails == ADC_MAX)))
    return float(np.sum(rails * rails)), clipped


def agc_step(power, clipped):
    target = AGC_WINDOW * AGC_TARGET
    if clipped > AGC_CLIP_LIMIT or power > 4 * target:
        return -6
    if power > 2 * target:
        return -3
    if power > 1.25 * target:
        return -1
    if power < target / 4:
        return 6
    if power < target / 2:
        return 3
    if power < 0.75 * target:
        return 1
    return 0


def agc_run(samples, word, loss_db, start):
    """Gain word after the loop has run over samples from start on."""
    at = start
    while at + AGC_WINDOW <= len(samples):
        gain = 10.0 ** ((AGC_GAIN_OFFSET_DB + word + loss_db) / 20.0)
        step = agc_step(*adc_window(samples[at:at + AGC_WINDOW], gain))
        at += AGC_WINDOW + 3
        if step:
            word = min(max(word + step, 0), AGC_GAIN_MAX)
            at += 3 * (AGC_BLANK + 1)
    return word


def survey_levels(args):
    """Path level when the estimate starts, after the loop has run over the
    preamble pairs ahead of the estimate. It starts from its idle word on noise
    alone (the top word without noise), or with --start any from a random word."""
    rng = np.random.default_rng(args.seed)
    levels = []
    for _ in range(args.frames):
        delay = rng.uniform(0.0, 1.0)
        phase = rng.uniform(0.0, 2.0 * math.pi)
        loss_db = rng.uniform(0.0, 20.0)
        taps = [rx_float.Finger(LEAD + delay, complex(np.exp(1j * phase)))]
        received = channel.analog_receive(PREAMBLE, taps)[:PAIR_SAMPLES * FIRST_PAIR]
        if args.start == "any":
            word = int(rng.integers(0, AGC_GAIN_MAX + 1))
            if args.snr is not None:
                received = channel.add_noise(received, noise_var(1.0, args.snr), rng)
        elif args.snr is None:
            word = AGC_GAIN_MAX
        else:
            idle = channel.add_noise(np.zeros(AGC_WINDOW * 40, dtype=np.complex128),
                                     noise_var(1.0, args.snr), rng)
            word = agc_run(idle, 0, loss_db, 0)
            received = channel.add_noise(received, noise_var(1.0, args.snr), rng)
        word = agc_run(received, word, loss_db, int(rng.integers(0, AGC_WINDOW)))
        levels.append(10.0 * 10.0 ** ((AGC_GAIN_OFFSET_DB + word + loss_db) / 20.0))
    levels = np.sort(np.array(levels))
    print("frames %d, %s, start %s: path level at the estimate %.2f to %.2f ADC steps, "
          "1 %% to 99 %% %.2f to %.2f, median %.2f"
          % (args.frames, "no noise" if args.snr is None else "%g dB per sample" % args.snr,
             args.start,
             levels[0], levels[-1], np.percentile(levels, 1), np.percentile(levels, 99),
             np.median(levels)))


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    commands = parser.add_subparsers(dest="command", required=True)
    cases = commands.add_parser("cases")
    cases.add_argument("--out", required=True)
    cases.add_argument("--ideal", action="store_true", help="skip the ADC and the DC estimate")
    sidelobes = commands.add_parser("sidelobes")
    weak = commands.add_parser("weak")
    weak.add_argument("--out", required=True)
    weak_pairs = commands.add_parser("weak-pairs")
    levels = commands.add_parser("levels")
    levels.add_argument("--snr", type=float, default=None,
                        help="per-sample SNR in dB, none without noise")
    levels.add_argument("--start", choices=("idle", "any"), default="idle")
    for command in (cases, sidelobes, weak, weak_pairs, levels):
        command.add_argument("--seed", type=int, default=1)
        command.add_argument("--frames", type=int, default=48)
    for command in (cases, sidelobes, weak, weak_pairs):
        command.add_argument("--gain", type=float, nargs=2, default=(0.8, 1.2),
                             help="range of the path gain, 1.0 being 10 ADC steps")
    weak.add_argument("--snr", type=float, default=20.0,
                      help="per-sample SNR in dB against the strongest path")
    weak_pairs.add_argument("--snr", type=float, nargs="+", default=[20.0],
                            help="per-sample SNRs in dB against the strongest path")
    for command in (weak, weak_pairs):
        command.add_argument("--below", type=float, nargs="+", default=[24.0, 28.0],
                             help="first path under the strongest, dB")
        command.add_argument("--ahead-ns", type=float, default=10.0)
    for command in (sidelobes, weak_pairs):
        command.add_argument("--window", type=int, default=64)
        command.add_argument("--factor", type=int, default=64, help="fp_factor in 1/16")
        command.add_argument("--shift", type=int, default=6, help="PEAK_THR_SHIFT")
    args = parser.parse_args()
    {"cases": write_cases, "sidelobes": survey_sidelobes, "weak": write_weak,
     "weak-pairs": survey_weak, "levels": survey_levels}[args.command](args)


if __name__ == "__main__":
    main()
