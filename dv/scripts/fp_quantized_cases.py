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

The floor of the threshold is either the present one, peak >> --shift in
every frame, or, with --gate, the gated floor of the first-path
description (section 2.1). The gate is open when spread^2 > GATE * N_cir,
the spread being the mean absolute difference of adjacent magnitudes over
bins 0 to 127, rounded down. While it is open there is no floor. While it
is shut the floor is --low-step * N_cir for a peak under --split * N_cir,
and otherwise the larger of peak >> --shift and --step * N_cir (a --shift
of 40 leaves the fraction out). N_cir is --ncir, 8 unless given, and N_rep
is raised to N_cir + 8 where needed. With --grade LIMIT STEP the floor falls
in steps as the spread rises: --step * N_cir while spread^2 <= GATE * N_cir,
then STEP * N_cir while spread^2 <= LIMIT * N_cir, and none above the
largest limit.

The climb stops on the first bin not below the next (m[i] >= m[i+1]), as
in the first-path description. With --climb strict it passes over equal
bins and stops on m[i] > m[i+1] or at the peak slot. A frame then counts as
timed on the path when the interpolated position, k - B[r] / 64 with the
table B of rtl/fp/mub_fp_bias_gen.py, lies within 1.5 bins of tau, because
a flat top moves k to its second bin. --timing prints the timestamp error
of the frames on the path in 1/64 sample, and --envelope the pairs per
estimate pair that the noise term alone would let decide, in bands of
spread^2 / N_cir. weak-pairs --compare-climb runs both climbs on each frame.

cases      writes one line per frame: the plateau position tau of the path
           in millionths of a bin (the pulse model of the first-path
           description, section 2), peak_bin, the noise floor (mean
           magnitude of bins 0 to 127, rounded down), the spread and the
           130 magnitudes of bins peak_bin - 128 to peak_bin + 1. Frames
           given by --frame come first.
sidelobes  prints, over random frames, the largest sum of two adjacent
           bins ahead of the path, relative to the peak magnitude, among the
           pairs from which the search of the first-path description would
           climb to a local maximum other than the path's, and the frames
           that the search times off the path. Frames whose largest bin is
           not on the path are counted apart and not searched. With --snr
           the frames carry noise at the ADC as in weak.
weak       writes frames of the same form for two paths, a weak first path
           ahead of the strongest, with complex white noise at a per-sample
           SNR (the strongest path's preamble power at the DAC, 100 g^2, over
           the noise power) added ahead of the ADC. tau is the first path's
           plateau position. Frames take the levels of --below in turn.
weak-pairs prints, over frames of the weak case, the smallest sum of two
           adjacent bins of the first path relative to the peak magnitude,
           the noise term of the threshold relative to the floor, and the
           frames in which the search climbs to the first path.
spread     prints the spread of single paths over bands of level and over
           SNRs, and the frames in which it opens the gate.
replay     runs the search over the frames of a case file and prints those
           that it times off the path.
levels     runs the AGC loop of the front-end description (section 5) on the
           preamble from a random path loss and prints the levels at which
           the path stands when the estimate starts.
"""

import argparse
import copy
import importlib.util
import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from mub_model import channel, codes, rx_float  # noqa: E402

BIAS_GENERATOR = Path(__file__).resolve().parents[2] / "rtl" / "fp" / "mub_fp_bias_gen.py"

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


def preamble_samples(pairs, n_rep=N_REP):
    chips = codes.preamble_chips(n_rep)[:2 * codes.GOLAY_LENGTH * pairs]
    return np.repeat(10.0 * chips, 2).astype(np.complex128)


PREAMBLE = preamble_samples(FIRST_PAIR + N_CIR + 2)
PREAMBLES = {N_CIR: PREAMBLE}


def preamble_for(n_cir):
    """DAC samples up to two pairs past the estimate, N_rep at least N_cir + 8."""
    if n_cir not in PREAMBLES:
        PREAMBLES[n_cir] = preamble_samples(FIRST_PAIR + n_cir + 2, max(N_REP, n_cir + 8))
    return PREAMBLES[n_cir]


def magnitude(bins):
    x = np.abs(np.rint(bins.real)).astype(np.int64)
    y = np.abs(np.rint(bins.imag)).astype(np.int64)
    hi = np.maximum(x, y)
    lo = np.minimum(x, y)
    return np.maximum(hi, hi - hi // 8 + lo // 2)


def estimate(delay, phase, gain, dc_shift, quantize=True, noise_var=0.0, rng=None, n_cir=N_CIR):
    """Magnitudes of the 1,024 bins and the plateau position of the path in bins."""
    taps = [rx_float.Finger(LEAD + delay, complex(gain * np.exp(1j * phase)))]
    return estimate_taps(taps, delay, dc_shift, quantize, noise_var, rng, n_cir)


def estimate_taps(taps, delay, dc_shift, quantize=True, noise_var=0.0, rng=None, n_cir=N_CIR):
    """Magnitudes of the 1,024 bins, placed so that a path at LEAD + delay has
    its plateau position (returned) near bin 256."""
    received = channel.analog_receive(preamble_for(n_cir), taps)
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
    for n in range(n_cir):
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


def weak_frame(rng, gain_low, gain_high, below_db, ahead, snr_db, n_cir=N_CIR):
    """Estimate of a first path below_db under the strongest and ahead samples
    before it, and the first path's plateau position."""
    delay, phase, gain, dc_shift = random_frame(rng, gain_low, gain_high)
    first_phase = rng.uniform(0.0, 2.0 * math.pi)
    first_gain = gain * 10.0 ** (-below_db / 20.0)
    taps = [rx_float.Finger(LEAD + delay - ahead, complex(first_gain * np.exp(1j * first_phase))),
            rx_float.Finger(LEAD + delay, complex(gain * np.exp(1j * phase)))]
    mags, tau = estimate_taps(taps, delay, dc_shift, noise_var=noise_var(gain, snr_db), rng=rng,
                              n_cir=n_cir)
    return mags, tau - ahead


# ------------------------------------------------------------------------------
# Search of the first-path description, section 2
# ------------------------------------------------------------------------------
def window(mags):
    peak_bin = int(np.argmax(mags))
    ext = np.zeros(WINDOW + 2, dtype=np.int64)
    ext[:] = mags[peak_bin - WINDOW:peak_bin + 2]
    return peak_bin, ext


def climb(ext, start, strict=False):
    """Local maximum from start. The strict climb passes over equal bins and
    stops at the peak slot."""
    k = start
    if strict:
        while k < WINDOW and ext[k] <= ext[k + 1]:
            k += 1
        return k
    while ext[k] < ext[k + 1]:
        k += 1
    return k


BIAS = []


def bias_table():
    """B of the first-path description, section 2, from its generator."""
    if not BIAS:
        spec = importlib.util.spec_from_file_location("mub_fp_bias_gen", BIAS_GENERATOR)
        generator = importlib.util.module_from_spec(spec)
        spec.loader.exec_module(generator)
        values = [round(-generator.SCALE * generator.solve((i + 0.5) / generator.ENTRIES))
                  for i in range(generator.ENTRIES)]
        BIAS.extend(min(generator.SCALE, max(0, value)) for value in values)
    return BIAS


def timed(ext, k):
    """Window position of the path timed at slot k, in bins, through r and B[r]."""
    total = int(ext[k - 1]) + int(ext[k + 1])
    r = 128 if total == 0 else (256 * int(ext[k + 1])) // total
    return k - bias_table()[min(r, 255)] / 64.0


def on_path(ext, k, tau, strict):
    """The strict climb is judged by the timestamp, since a flat top moves k
    one bin past the path's first maximum."""
    if k is None:
        return False
    return abs((timed(ext, k) if strict else k) - tau) <= 1.5


def spread(mags):
    """Mean absolute difference of adjacent magnitudes over bins 0 to 127, rounded down."""
    return int(np.abs(np.diff(mags[:128])).sum()) >> 7


class Rule:
    """Floor of the threshold, from the peak or gated by the spread."""

    def __init__(self, shift=6, gate=None, step=0, n_cir=N_CIR, split=None, low_step=0,
                 strict=False, grades=()):
        self.shift = shift
        self.gate = gate
        self.step = step
        self.n_cir = n_cir
        self.split = split
        self.low_step = low_step
        self.strict = strict
        self.grades = sorted(grades)

    def is_open(self, spread_value):
        if self.gate is None:
            return False
        limit = max([self.gate] + [grade for grade, _ in self.grades])
        return spread_value * spread_value > limit * self.n_cir

    def floor(self, peak, spread_value):
        if self.is_open(spread_value):
            return 0
        if self.grades and spread_value * spread_value > self.gate * self.n_cir:
            square = spread_value * spread_value
            return next(step for grade, step in self.grades
                        if square <= grade * self.n_cir) * self.n_cir
        if self.split is not None and peak < self.split * self.n_cir:
            return self.low_step * self.n_cir
        return max(int(peak) >> self.shift, self.step * self.n_cir)


def as_rule(rule):
    return rule if isinstance(rule, Rule) else Rule(shift=rule)


def thresholds(ext, noise, factor, rule, spread_value=0):
    """thr and pthr of the search, factor in 1/16; rule is a Rule or a floor shift from the peak."""
    thr = max((factor * noise) >> 4, as_rule(rule).floor(ext[WINDOW], spread_value))
    return thr, 2 * thr + (thr >> 2)


def search(ext, noise, factor, fp_window, rule, spread_value=0):
    """Window slot of the local maximum that the search climbs to, or None."""
    thr, pthr = thresholds(ext, noise, factor, rule, spread_value)
    for start in range(WINDOW - fp_window, WINDOW):
        if ext[start] + ext[start + 1] > pthr:
            return climb(ext, start, as_rule(rule).strict)
    return WINDOW if ext[WINDOW] > thr else None


def first_pair(mags, tau):
    """Largest sum of two adjacent bins over the first path at tau."""
    base = int(math.floor(tau))
    return max(int(mags[i]) + int(mags[i + 1]) for i in range(base - 2, base + 2))


def critical_pair(mags, tau, fp_window, strict=False):
    """Largest pair ratio ahead of the path whose climb misses the path's maximum."""
    peak_bin, ext = window(mags)
    worst = 0.0
    where = 0.0
    for start in range(WINDOW - fp_window, WINDOW):
        if on_path(ext, climb(ext, start, strict), tau - (peak_bin - WINDOW), strict):
            break
        ratio = (ext[start] + ext[start + 1]) / ext[WINDOW]
        if ratio > worst:
            worst = ratio
            where = peak_bin - WINDOW + start - tau
    return worst, where


# ------------------------------------------------------------------------------
# Commands
# ------------------------------------------------------------------------------
def rule_of(args):
    return Rule(args.shift, args.gate, args.step, args.ncir, args.split, args.low_step,
                args.climb == "strict", [tuple(grade) for grade in args.grade])


def rule_text(args):
    climb_text = ", strict climb" if args.climb == "strict" else ""
    if args.gate is None:
        return "at shift %d%s" % (args.shift, climb_text)
    split = "" if args.split is None else ", split %d, low step %d" % (args.split, args.low_step)
    grades = "".join(", grade %d step %d" % tuple(grade) for grade in sorted(args.grade))
    return "gate %d, shift %d, step %d%s%s, N_cir %d%s" % (args.gate, args.shift, args.step, split,
                                                         grades, args.ncir, climb_text)


def frame_line(mags, tau):
    peak_bin, ext = window(mags)
    noise = int(mags[:128].sum()) >> 7
    return "%d %d %d %d %s" % (round(tau * 1e6), peak_bin, noise, spread(mags),
                               " ".join(str(int(v)) for v in ext))


CASE_HEADER = [
    "# from the reference model dv/model; do not edit",
    "# tau_millionths peak_bin noise spread mag[peak_bin - 128] ... mag[peak_bin + 1]",
]


def write_cases(args):
    rng = np.random.default_rng(args.seed)
    given = "".join(" --frame %s" % " ".join(values) for values in args.frame)
    lines = ["# written by dv/scripts/fp_quantized_cases.py cases --seed %d --frames %d"
             " --gain %.2f %.2f%s" % (args.seed, args.frames, args.gain[0], args.gain[1], given)]
    lines += CASE_HEADER
    for values in args.frame:
        delay, phase, gain = (float(v) for v in values[:3])
        dc_shift = (int(values[3]), int(values[4]))
        mags, tau = estimate(delay, phase, gain, dc_shift, quantize=not args.ideal)
        lines.append(frame_line(mags, tau))
    for _ in range(args.frames):
        delay, phase, gain, dc_shift = random_frame(rng, *args.gain)
        mags, tau = estimate(delay, phase, gain, dc_shift, quantize=not args.ideal)
        lines.append(frame_line(mags, tau))
    Path(args.out).parent.mkdir(parents=True, exist_ok=True)
    Path(args.out).write_text("\n".join(lines) + "\n")


def given_frames(values):
    for frame in values:
        yield float(frame[0]), float(frame[1]), float(frame[2]), (int(frame[3]), int(frame[4]))


def survey_sidelobes(args):
    rng = np.random.default_rng(args.seed)
    rule = rule_of(args)
    worst = 0.0
    worst_per_pair = 0.0
    hits = 0
    margin = math.inf
    missed = 0
    opened = 0
    missed_open = 0
    hidden = 0
    errors = []
    past = 0
    envelope = Envelope("critical pairs over the noise term's pthr (need the floor)")
    noise_rule = Rule(40, strict=rule.strict)
    given = list(given_frames(args.frame))
    for index in range(len(given) + args.frames):
        if index < len(given):
            delay, phase, gain, dc_shift = given[index]
        else:
            delay, phase, gain, dc_shift = random_frame(rng, *args.gain)
        if args.snr is None:
            mags, tau = estimate(delay, phase, gain, dc_shift, n_cir=args.ncir)
        else:
            mags, tau = estimate(delay, phase, gain, dc_shift, noise_var=noise_var(gain, args.snr),
                                 rng=rng, n_cir=args.ncir)
        if abs(int(np.argmax(mags)) - tau) > 1.5:
            hidden += 1
            continue
        ratio, where = critical_pair(mags, tau, args.window, rule.strict)
        hits += ratio > 0.0
        peak_bin, ext = window(mags)
        noise = int(mags[:128].sum()) >> 7
        spread_value = spread(mags)
        opened += rule.is_open(spread_value)
        worst_per_pair = max(worst_per_pair, ratio * ext[WINDOW] / args.ncir)
        if args.envelope:
            _, noise_pthr = thresholds(ext, noise, args.factor, noise_rule)
            envelope.add(spread_value, args.ncir, ratio * ext[WINDOW], noise_pthr)
        if ratio > 0.0:
            _, pthr = thresholds(ext, noise, args.factor, rule, spread_value)
            margin = min(margin, 20.0 * math.log10(pthr / (ratio * ext[WINDOW])) if pthr else -math.inf)
        k = search(ext, noise, args.factor, args.window, rule, spread_value)
        tau_slot = tau - (peak_bin - WINDOW)
        off = not on_path(ext, k, tau_slot, rule.strict)
        missed += off
        missed_open += off and rule.is_open(spread_value)
        if args.timing and not off:
            errors.append(64.0 * (timed(ext, k) - tau_slot))
            past += k > math.floor(tau_slot) + 2
        if ratio > worst:
            worst = ratio
            print("delay %.3f phase %.3f gain %.3f dc %+d %+d: pair %.5f of the peak at %+.2f bins"
                  % (delay, phase, gain, dc_shift[0], dc_shift[1], ratio, where))
        if off and args.gate is not None:
            found = "no first path" if k is None else "found at %+.2f bins" % (peak_bin - WINDOW + k - tau)
            print("off the path: delay %.6f phase %.6f gain %.6f dc %+d %+d, spread %d, %s"
                  % (delay, phase, gain, dc_shift[0], dc_shift[1], spread_value, found))
    opened_text = "" if args.gate is None else ", gate open %d, off the path with it open %d" % (
        opened, missed_open)
    hidden_text = "" if not hidden else ", peak off the path (no path to time) %d" % hidden
    print("frames %d%s, with a critical pair %d, largest pair %.5f of the peak, "
          "smallest margin under pthr %.2f dB, timed off the path %d%s, %s"
          % (args.frames + len(args.frame), hidden_text, hits, worst, margin, missed, opened_text,
             rule_text(args)))
    if args.per_pair:
        print("largest critical pair per estimate pair %.0f" % worst_per_pair)
    if args.timing:
        print_timing(errors, past)
    if args.envelope:
        envelope.print()


ENVELOPE_EDGES = [0, 1, 128, 256, 512, 768, 1024, 1536, 2048, 2560, 3072, 3584, 4608, 8192]


class Envelope:
    """Pairs per estimate pair in bands of spread^2 / N_cir. A pair is counted
    as needing the floor when the noise term alone would let it decide."""

    def __init__(self, title):
        self.title = title
        self.bands = {}

    def add(self, spread_value, n_cir, pair, noise_pthr):
        square = spread_value * spread_value / n_cir
        band = max(i for i, edge in enumerate(ENVELOPE_EDGES) if square >= edge)
        entry = self.bands.setdefault(band, [0, 0, 0.0, math.inf])
        entry[0] += 1
        if pair > noise_pthr:
            entry[1] += 1
            entry[2] = max(entry[2], pair / n_cir)
            entry[3] = min(entry[3], pair / n_cir)

    def print(self):
        print(self.title)
        for band in sorted(self.bands):
            frames, over, largest, smallest = self.bands[band]
            high = ENVELOPE_EDGES[band + 1] if band + 1 < len(ENVELOPE_EDGES) else math.inf
            print("  spread^2/N_cir %5d to %5s: frames %5d, over the noise pthr %5d,"
                  " pair per estimate pair largest %6.0f smallest %6.0f"
                  % (ENVELOPE_EDGES[band], "%d" % high if high < math.inf else "up", frames, over,
                     largest if over else 0, smallest if over else 0))


class ClimbComparison:
    """Frames timed on the path under both climbs, where the strict climb moves k."""

    def __init__(self):
        self.frames = 0
        self.moved = 0
        self.far = 0
        self.changes = []
        self.errors = {False: 0.0, True: 0.0}

    def add(self, ext, noise, factor, fp_window, rule, spread_value, tau_slot):
        found = {}
        for strict in (False, True):
            climbing = copy.copy(rule)
            climbing.strict = strict
            found[strict] = search(ext, noise, factor, fp_window, climbing, spread_value)
            if not on_path(ext, found[strict], tau_slot, strict):
                return
        self.frames += 1
        for strict in (False, True):
            error = abs(64.0 * (timed(ext, found[strict]) - tau_slot))
            self.errors[strict] = max(self.errors[strict], error)
        if found[True] != found[False]:
            self.moved += 1
            self.far += found[True] - found[False] > 1
            change = 64.0 * (timed(ext, found[True]) - timed(ext, found[False]))
            if abs(change) > 0.5:
                self.changes.append(change)

    def print(self):
        largest = max((abs(change) for change in self.changes), default=0.0)
        print("  climbs: %d frames on the path under both, k moved in %d (more than one bin in %d),"
              " timestamp changed in %d by up to %.2f/64, largest error tie %.2f/64 strict %.2f/64"
              % (self.frames, self.moved, self.far, len(self.changes), largest,
                 self.errors[False], self.errors[True]))


def print_timing(errors, past):
    """Timestamp error of the frames timed on the path, in 1/64 sample."""
    if not errors:
        print("timestamp: no frame timed on the path")
        return
    values = np.abs(np.array(errors))
    print("timestamp of %d frames on the path: largest error %.2f/64, mean %+.2f/64,"
          " RMS %.2f/64, local maximum more than a bin past the path's first %d"
          % (len(errors), values.max(), float(np.mean(errors)),
             float(np.sqrt(np.mean(np.square(errors)))), past))


def replay(args):
    """Search of every frame of a case file under the rule."""
    rule = rule_of(args)
    found = 0
    opened = 0
    frames = 0
    errors = []
    past = 0
    for line in Path(args.case).read_text().splitlines():
        if line.startswith("#"):
            continue
        values = [int(v) for v in line.split()]
        if len(values) != 4 + WINDOW + 2:
            raise SystemExit("unparsed line in %s: %d values" % (args.case, len(values)))
        tau = values[0] / 1e6 - (values[1] - WINDOW)
        noise, spread_value = values[2], values[3]
        ext = np.array(values[4:], dtype=np.int64)
        opened += rule.is_open(spread_value)
        k = search(ext, noise, args.factor, args.window, rule, spread_value)
        on = on_path(ext, k, tau, rule.strict)
        found += on
        frames += 1
        if on and args.timing:
            errors.append(64.0 * (timed(ext, k) - tau))
            past += k > math.floor(tau) + 2
        if not on:
            print("frame %d: %s" % (frames, "no first path" if k is None else
                                     "found at %+.2f bins" % (k - tau)))
    print("%s: %d frames, %d timed on the path%s, %s"
          % (args.case, frames, found, "" if args.gate is None else ", gate open %d" % opened,
             rule_text(args)))
    if args.timing:
        print_timing(errors, past)


def write_weak(args):
    rng = np.random.default_rng(args.seed)
    ahead = args.ahead_ns / channel.SAMPLE_NS
    lines = [
        "# written by dv/scripts/fp_quantized_cases.py weak --seed %d --frames %d"
        " --gain %.2f %.2f --snr %g --below %s --ahead-ns %g"
        % (args.seed, args.frames, args.gain[0], args.gain[1], args.snr,
           " ".join("%g" % b for b in args.below), args.ahead_ns),
    ]
    lines += CASE_HEADER
    for frame in range(args.frames):
        below = args.below[frame % len(args.below)]
        mags, tau = weak_frame(rng, args.gain[0], args.gain[1], below, ahead, args.snr)
        lines.append(frame_line(mags, tau))
    Path(args.out).parent.mkdir(parents=True, exist_ok=True)
    Path(args.out).write_text("\n".join(lines) + "\n")


def survey_weak(args):
    ahead = args.ahead_ns / channel.SAMPLE_NS
    rule = rule_of(args)
    closed = Rule(args.shift, 0, args.step, args.ncir, args.split, args.low_step, rule.strict)
    for snr in args.snr:
        for below in args.below:
            rng = np.random.default_rng(args.seed)
            pairs = []
            ratios = []
            margins = []
            found = 0
            opened = 0
            envelope = Envelope("first pairs over the noise term's pthr (the floor must stay under)")
            climbs = ClimbComparison()
            for _ in range(args.frames):
                mags, tau = weak_frame(rng, args.gain[0], args.gain[1], below, ahead, snr, args.ncir)
                peak_bin, ext = window(mags)
                noise = int(mags[:128].sum()) >> 7
                spread_value = spread(mags)
                opened += rule.is_open(spread_value)
                floor = closed.floor(ext[WINDOW], 0)
                pairs.append(first_pair(mags, tau) / ext[WINDOW])
                margins.append(first_pair(mags, tau) / max(2 * floor + (floor >> 2), 1))
                ratios.append(((args.factor * noise) >> 4) / floor if floor else math.inf)
                k = search(ext, noise, args.factor, args.window, rule, spread_value)
                found += on_path(ext, k, tau - (peak_bin - WINDOW), rule.strict)
                if args.envelope:
                    _, noise_pthr = thresholds(ext, noise, args.factor, Rule(40))
                    envelope.add(spread_value, args.ncir, first_pair(mags, tau), noise_pthr)
                if args.compare_climb:
                    climbs.add(ext, noise, args.factor, args.window, rule, spread_value,
                               tau - (peak_bin - WINDOW))
            if args.gate is None:
                pthr = 2.25 / 2 ** args.shift
                over = "%.2f dB over %.4f" % (20.0 * math.log10(min(pairs) / pthr), pthr)
                rule_part = " " + rule_text(args)
            else:
                over = "%.2f dB over the floor's pthr" % (20.0 * math.log10(min(margins)))
                rule_part = ", gate open in %d, %s" % (opened, rule_text(args))
            print("snr %5.1f dB, first path %4.1f dB under: smallest first pair %.4f of the peak"
                  " (%s), noise term over floor median %.3f max %.3f,"
                  " first path found in %d of %d%s"
                  % (snr, below, min(pairs), over, float(np.median(ratios)), max(ratios), found,
                     args.frames, rule_part))
            if args.envelope:
                envelope.print()
            if args.compare_climb:
                climbs.print()


def survey_spread(args):
    """Spread of single paths over levels and SNRs, against the gate."""
    edges = [level / 10.0 for level in args.levels]
    bands = list(zip(edges[:-1], edges[1:]))
    for snr in args.snr:
        for low, high in bands:
            rng = np.random.default_rng(args.seed)
            values = []
            noises = []
            for _ in range(args.frames):
                delay, phase, gain, dc_shift = random_frame(rng, low, high)
                variance = 0.0 if snr is None else noise_var(gain, snr)
                mags, _ = estimate(delay, phase, gain, dc_shift, noise_var=variance, rng=rng,
                                   n_cir=args.ncir)
                values.append(spread(mags))
                noises.append(int(mags[:128].sum()) >> 7)
            values = np.array(values, dtype=np.int64)
            square = values * values / args.ncir
            opened = int(np.count_nonzero(values * values > args.gate * args.ncir))
            print("N_cir %2d, %s, %5.2f to %5.2f ADC steps: spread min %d median %d max %d,"
                  " spread^2/N_cir min %.0f max %.0f, noise median %d, gate %d open in %d of %d"
                  % (args.ncir, "no noise" if snr is None else "%g dB per sample" % snr,
                     10.0 * low, 10.0 * high, values.min(), int(np.median(values)), values.max(),
                     square.min(), square.max(), int(np.median(noises)), args.gate, opened,
                     args.frames), flush=True)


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


def snr_or_none(text):
    return None if text == "none" else float(text)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    commands = parser.add_subparsers(dest="command", required=True)
    cases = commands.add_parser("cases")
    cases.add_argument("--out", required=True)
    cases.add_argument("--ideal", action="store_true", help="skip the ADC and the DC estimate")
    sidelobes = commands.add_parser("sidelobes")
    sidelobes.add_argument("--snr", type=float, default=None,
                           help="per-sample SNR in dB, none without noise")
    replay_case = commands.add_parser("replay")
    replay_case.add_argument("case", help="case file written by cases or weak")
    for command in (cases, sidelobes):
        command.add_argument("--frame", nargs=5, action="append", default=[],
                             metavar=("DELAY", "PHASE", "GAIN", "DC_I", "DC_Q"),
                             help="a given frame, taken ahead of the random ones")
    weak = commands.add_parser("weak")
    weak.add_argument("--out", required=True)
    weak_pairs = commands.add_parser("weak-pairs")
    spread_survey = commands.add_parser("spread")
    spread_survey.add_argument("--snr", type=snr_or_none, nargs="+", default=[None, 20.0],
                               help="per-sample SNRs in dB, none without noise")
    spread_survey.add_argument("--levels", type=float, nargs="+", default=[3, 5, 8, 12, 16, 20],
                               help="edges of the level bands in ADC steps")
    levels = commands.add_parser("levels")
    levels.add_argument("--snr", type=float, default=None,
                        help="per-sample SNR in dB, none without noise")
    levels.add_argument("--start", choices=("idle", "any"), default="idle")
    for command in (cases, sidelobes, weak, weak_pairs, spread_survey, levels):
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
    for command in (sidelobes, weak_pairs, replay_case):
        command.add_argument("--window", type=int, default=64)
        command.add_argument("--factor", type=int, default=64, help="fp_factor in 1/16")
        command.add_argument("--shift", type=int, default=6, help="floor as the peak over 2^SHIFT, 40 for none")
        command.add_argument("--step", type=int, default=0,
                             help="floor per estimate pair, with --gate")
        command.add_argument("--split", type=int, default=None,
                             help="peak per estimate pair under which --low-step applies")
        command.add_argument("--low-step", type=int, default=0,
                             help="floor per estimate pair under --split")
        command.add_argument("--climb", choices=("tie", "strict"), default="tie",
                             help="stop on m[i] >= m[i+1] (tie) or pass over equal bins (strict)")
        command.add_argument("--grade", type=int, nargs=2, action="append", default=[],
                             metavar=("LIMIT", "STEP"),
                             help="floor STEP * N_cir while GATE * N_cir < spread^2 <= LIMIT * N_cir")
    for command in (sidelobes, replay_case):
        command.add_argument("--timing", action="store_true",
                             help="timestamp error of the frames on the path, through B[r]")
    weak_pairs.add_argument("--compare-climb", action="store_true",
                            help="frames in which the strict climb moves k, and their timestamps")
    for command in (sidelobes, weak_pairs):
        command.add_argument("--envelope", action="store_true",
                             help="pairs per estimate pair in bands of spread^2 / N_cir")
    sidelobes.add_argument("--per-pair", action="store_true",
                           help="largest critical pair per estimate pair")
    for command in (sidelobes, weak_pairs, spread_survey, replay_case):
        command.add_argument("--ncir", type=int, default=N_CIR, help="estimate pairs")
    for command in (sidelobes, weak_pairs, replay_case):
        command.add_argument("--gate", type=int, default=None,
                             help="floor only while spread^2 <= GATE * N_cir")
    spread_survey.add_argument("--gate", type=int, default=3584, help="gate of the count")
    args = parser.parse_args()
    {"cases": write_cases, "sidelobes": survey_sidelobes, "weak": write_weak,
     "weak-pairs": survey_weak, "spread": survey_spread, "replay": replay,
     "levels": survey_levels}[args.command](args)


if __name__ == "__main__":
    main()
