#!/usr/bin/env python3
# ==============================================================================
# sts_rx_case.py : one STS receive check case from the reference model
# ==============================================================================
"""Complete a received STS frame of sts_model_vectors.py rx for the testbench.

The folder given with --vec holds samples.txt, frame.txt, corr.txt and
result.txt. This script draws the frame's settings from the seed (index
shift, lane phase, drift, antenna delay, the RX timestamp and the pass rule),
runs the model's receiver on the recorded samples with the chips the
receiver will use, and writes case.txt (key=value, decimal, with key and v
as 32 hex digits) and expect.txt (one line per lag: re and im of A[t]).
With --wrong-key the receiver's key differs from the sender's in one bit.
With --null-pairs samples.txt is rewritten so that the two samples of every
chip cancel at lag zero (+40 c, -40 c), which leaves every lag-zero pair
sum at zero while the odd lags hold the sequence. With --early N samples.txt
is recorded again from the model with a second, earlier path N samples
ahead of the frame's own, --early-db below it, at --snr per sample.

Two forms of an attack without the key replace samples.txt as well.
--cancel-pairs sends b_k on the first and -b_k on the second sample of
every chip (b_k a random sign at one random phase) with noise 20 dB below,
so every pair sum at lag zero holds only noise and those of the odd lags
are large. --gap-energy puts random samples only into the 56 samples
before each segment's chips, which only the early lags read. --silent
sets every sample to zero, so that E is zero.
"""

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from mub_model import sts  # noqa: E402
from mub_model.channel import add_noise, analog_receive  # noqa: E402
from mub_model.rx_float import Finger  # noqa: E402
from mub_model.tx import transmit_sts  # noqa: E402
from mub_model.rx_float import (TIME_MOD, sts_check, sts_chip_indices,  # noqa: E402
                                sts_correlate, sts_first_path, sts_time)

INDEX_MOD = 1 << 34
DRIFT_LIMIT = (1 << 23) - 1
FP_LIMIT = 3584
NULL_PAIR_LEVEL = 40

# Attack samples: level per rail and the noise below it
ATTACK_LEVEL = 80
ATTACK_NOISE_DB = 20
GAP_SAMPLES = 56
RAIL_LIMIT = 127

# Recording as in sts_model_vectors.py rx: ADC gain, limits and rail units
RECORD_LEAD = 64
ADC_GAIN = 0.8
ADC_LIMIT = 31
RAIL_UNITS = 4


def read_pairs(path):
    values = {}
    for line in Path(path).read_text().splitlines():
        if "=" in line:
            name, value = line.split("=", 1)
            values[name.strip()] = int(value.strip(), 0)
    return values


def register_value(frame, name):
    return sum(frame[f"{name}{i}"] << (32 * (3 - i)) for i in range(4))


def two_path_record(frame, key, v, n_seg, early, early_db, snr_db, rng):
    """The frame through its own path and one earlier path, with noise."""
    sent = transmit_sts(key, v, frame["n_rep"], n_seg)
    delay = frame["delay"] / 1000.0
    phases = rng.uniform(0, 2 * np.pi, 2)
    fingers = [Finger(delay - early, 10 ** (early_db / 20) * np.exp(1j * phases[0])),
               Finger(delay, np.exp(1j * phases[1]))]
    received = analog_receive(np.concatenate([np.zeros(RECORD_LEAD), sent.samples]), fingers)
    if snr_db is not None:
        received = add_noise(received, 100.0 / 10.0 ** (snr_db / 10.0), rng)
    rails = [RAIL_UNITS * np.clip(np.rint(ADC_GAIN * part), -ADC_LIMIT - 1, ADC_LIMIT)
             for part in (received.real, received.imag)]
    return rails[0] + 1j * rails[1]


def rail_samples(values):
    """Rounded and limited to the 8-bit rails."""
    return (np.clip(np.rint(values.real), -RAIL_LIMIT, RAIL_LIMIT)
            + 1j * np.clip(np.rint(values.imag), -RAIL_LIMIT, RAIL_LIMIT))


def cancel_pair_record(length, starts, rng):
    """b_k and -b_k on the two samples of every chip, with noise."""
    noise = ATTACK_LEVEL * 10 ** (-ATTACK_NOISE_DB / 20) / np.sqrt(2)
    samples = noise * (rng.standard_normal(length) + 1j * rng.standard_normal(length))
    level = ATTACK_LEVEL * np.exp(1j * rng.uniform(0, 2 * np.pi))
    signs = rng.choice([-1.0, 1.0], len(starts))
    samples[starts] += level * signs
    samples[starts + 1] -= level * signs
    return rail_samples(samples)


def gap_record(length, segment_starts, rng):
    """Random samples in the 56 samples before each segment's chips only."""
    samples = np.zeros(length, dtype=np.complex128)
    for start in segment_starts:
        gap = np.arange(start - GAP_SAMPLES, start)
        samples[gap] = ATTACK_LEVEL * (rng.choice([-1.0, 1.0], GAP_SAMPLES)
                                       + 1j * rng.choice([-1.0, 1.0], GAP_SAMPLES))
    return samples


def write_samples(path, samples):
    path.write_text("".join(f"{int(s.real)} {int(s.imag)}\n" for s in samples))


def parse_arguments(argv):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--vec", type=Path, required=True, help="folder of the rx vectors")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--drift", type=int, help="tl.drift, 2^-36 sample per sample")
    parser.add_argument("--shift", type=int, help="added to every sample index")
    parser.add_argument("--offset", type=int, default=0,
                        help="STS first path less the RX timestamp, 1/64 sample")
    parser.add_argument("--tol", type=int, default=32, help="STS_TOL")
    parser.add_argument("--min-qual", type=int, default=32, help="STS_MIN_QUAL")
    parser.add_argument("--ts-invalid", action="store_true")
    parser.add_argument("--fp-offset", type=int, help="preamble first-path offset")
    parser.add_argument("--not-ok", action="store_true", help="counter value not usable")
    parser.add_argument("--wrong-key", action="store_true")
    parser.add_argument("--null-pairs", action="store_true")
    parser.add_argument("--cancel-pairs", action="store_true")
    parser.add_argument("--gap-energy", action="store_true")
    parser.add_argument("--silent", action="store_true")
    parser.add_argument("--early", type=float, help="early path, samples ahead")
    parser.add_argument("--early-db", type=float, default=-6.0, help="early path level")
    parser.add_argument("--snr", type=float, help="with --early: SNR per sample in dB")
    return parser.parse_args(argv)


def main(argv=None):
    args = parse_arguments(argv)
    rng = np.random.default_rng(args.seed + 7919)
    frame = read_pairs(args.vec / "frame.txt")
    n_seg = frame["n_seg"]
    thresh = frame["sts_thresh"]
    floor = frame["sts_floor"]
    key = register_value(frame, "key")
    v = register_value(frame, "v")

    rows = [line.split() for line in (args.vec / "samples.txt").read_text().splitlines()]
    samples = np.array([int(a) + 1j * int(b) for a, b in rows])
    sfd_model = frame["sfd_idx"] - frame["first_idx"]

    rx_key = key ^ (1 << int(rng.integers(0, 128))) if args.wrong_key else key
    chips = sts.chips(rx_key, v, n_seg)
    if args.early is not None:
        samples = two_path_record(frame, key, v, n_seg, args.early, args.early_db, args.snr, rng)
        write_samples(args.vec / "samples.txt", samples)
    if args.null_pairs:
        starts = sts_chip_indices(sfd_model, n_seg, len(chips) // n_seg)
        samples = np.zeros(len(samples), dtype=np.complex128)
        samples[starts] = NULL_PAIR_LEVEL * chips
        samples[starts + 1] = -NULL_PAIR_LEVEL * chips
        write_samples(args.vec / "samples.txt", samples)
    if args.cancel_pairs:
        starts = sts_chip_indices(sfd_model, n_seg, len(chips) // n_seg)
        samples = cancel_pair_record(len(samples), starts, rng)
        write_samples(args.vec / "samples.txt", samples)
    if args.gap_energy:
        segment_starts = sts_chip_indices(sfd_model, n_seg, 1)
        samples = gap_record(len(samples), segment_starts, rng)
        write_samples(args.vec / "samples.txt", samples)
    if args.silent:
        samples = np.zeros(len(samples), dtype=np.complex128)
        write_samples(args.vec / "samples.txt", samples)
    correlation, energy = sts_correlate(samples, sfd_model, chips, n_seg)
    result = sts_first_path(correlation, energy, thresh, floor)

    shift = int(rng.integers(0, INDEX_MOD)) if args.shift is None else args.shift
    drift = int(rng.integers(-DRIFT_LIMIT, DRIFT_LIMIT + 1)) if args.drift is None else args.drift
    ant_delay = int(rng.integers(0, 1 << 16))
    fp_offset = int(rng.integers(0, FP_LIMIT + 1)) if args.fp_offset is None else args.fp_offset
    sfd_port = (frame["sfd_idx"] + shift) % INDEX_MOD

    if result.found:
        ts_sts = sts_time(sfd_port, result, drift, n_seg, ant_delay) % TIME_MOD
    else:
        ts_sts = int(rng.integers(0, TIME_MOD))
    ts = (ts_sts - args.offset) % TIME_MOD
    check = sts_check(result, ts_sts, ts, args.tol, args.min_qual, not args.ts_invalid,
                      fp_offset, not args.not_ok)

    values = dict(
        n_seg=n_seg, sts_seg=frame["sts_seg"], thresh=thresh, floor=floor,
        first_idx=frame["first_idx"], sfd_idx=frame["sfd_idx"], samples=len(samples),
        shift=shift, phase=int(rng.integers(0, 3)), drift=drift, ant_delay=ant_delay,
        ts=ts, ts_invalid=int(args.ts_invalid), fp_offset=fp_offset, tol=args.tol,
        min_qual=args.min_qual, ok=int(not args.not_ok),
        key=f"{rx_key:032x}", v=f"{v:032x}",
        energy=int(energy), found=int(result.found),
        peak_lag=result.peak_lag if result.found else 0, delta=result.fraction,
        ts_sts=ts_sts, diff=check.diff, quality=check.quality, fail=int(check.fail))
    (args.vec / "case.txt").write_text("".join(f"{k}={val}\n" for k, val in values.items()))
    (args.vec / "expect.txt").write_text("".join(
        f"{int(a.real)} {int(a.imag)}\n" for a in correlation))
    return 0


if __name__ == "__main__":
    sys.exit(main())
