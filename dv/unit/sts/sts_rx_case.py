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
as 32 hex digits), expect.txt (one line per lag: re and im of A[t] of the
segments on the frame's port) and expect_other.txt (the same for the
segments on the other port, all zero unless the frame is an AoA frame).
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

--aoa makes the frame an AoA frame, whose segments the receiver splits
between its two antenna ports. With --theta the frame is recorded again
through both ports of the model's two-port channel, for a path from that
angle, behind the receiver's antenna switch, at --snr per sample.
--other-noise replaces every segment on the other port by noise, as from
an antenna that receives nothing, and --other-gain scales those segments,
noise included, by a gain in dB. --sfd-shift N places the receiver's SFD
reference N samples ahead of the path, so that the path lies at lag +N.
"""

import argparse
import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from mub_model import aoa, framing, sts  # noqa: E402
from mub_model.channel import (AoaPath, add_noise, analog_receive, switch_ports,  # noqa: E402
                               switch_schedule, two_port_receive)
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

# Two-port recording: half-wave spacing, and the switch's delay from the
# swap request to the first sample of the new port and its settling time
HALF_WAVE = 0.5
SWITCH_LATENCY = 24
SWITCH_SETTLE = 200
OTHER_NOISE_LEVEL = 20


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


def two_port_record(frame, key, v, n_seg, sfd_index, theta, ant_sel, snr_db, rng):
    """The AoA frame through both ports and the receiver's antenna switch, with noise."""
    sent = transmit_sts(key, v, frame["n_rep"], n_seg)
    path = AoaPath(frame["delay"] / 1000.0, np.exp(1j * rng.uniform(0, 2 * np.pi)),
                   math.radians(theta))
    rf_phases = tuple(rng.uniform(0, 2 * np.pi, 2))
    port0, port1 = two_port_receive(np.concatenate([np.zeros(RECORD_LEAD), sent.samples]),
                                    [path], HALF_WAVE, rf_phases=rf_phases)
    ports = switch_schedule(len(port0), sfd_index, n_seg, ant_sel,
                            aoa.segment_ports(n_seg, True, ant_sel), latency=SWITCH_LATENCY)
    received = switch_ports(port0, port1, ports, settle=SWITCH_SETTLE)
    if snr_db is not None:
        received = add_noise(received, 100.0 / 10.0 ** (snr_db / 10.0), rng)
    rails = [RAIL_UNITS * np.clip(np.rint(ADC_GAIN * part), -ADC_LIMIT - 1, ADC_LIMIT)
             for part in (received.real, received.imag)]
    return rails[0] + 1j * rails[1]


def other_noise_record(samples, sfd_index, n_seg, other_mask, rng):
    """Noise alone in every segment slot of the other port, gap included."""
    samples = samples.copy()
    for segment in range(n_seg):
        if (other_mask >> segment) & 1:
            first = sfd_index + framing.STS_SEGMENT_SAMPLES * segment
            span = slice(first, first + framing.STS_SEGMENT_SAMPLES)
            count = len(samples[span])
            noise = OTHER_NOISE_LEVEL * (rng.standard_normal(count)
                                         + 1j * rng.standard_normal(count))
            samples[span] = rail_samples(noise)
    return samples


def other_gain_record(samples, sfd_index, n_seg, other_mask, gain_db):
    """Every segment slot of the other port, gap included, scaled by a gain."""
    samples = samples.copy()
    for segment in range(n_seg):
        if (other_mask >> segment) & 1:
            first = sfd_index + framing.STS_SEGMENT_SAMPLES * segment
            span = slice(first, first + framing.STS_SEGMENT_SAMPLES)
            samples[span] = rail_samples(10 ** (gain_db / 20) * samples[span])
    return samples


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
    parser.add_argument("--snr", type=float, help="with --early or --theta: SNR per sample in dB")
    parser.add_argument("--aoa", action="store_true", help="an AoA frame")
    parser.add_argument("--ant-sel", type=int, choices=(0, 1),
                        help="the frame's port, drawn from the antenna delay when not given")
    parser.add_argument("--theta", type=float, help="with --aoa: path angle in degrees")
    parser.add_argument("--other-noise", action="store_true",
                        help="with --aoa: noise alone on the other port")
    parser.add_argument("--other-gain", type=float,
                        help="with --aoa: gain of the other port's segments in dB")
    parser.add_argument("--sfd-shift", type=int, default=0,
                        help="receiver's SFD reference this many samples ahead of the path")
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
    sfd_idx = frame["sfd_idx"] - args.sfd_shift
    sfd_model = sfd_idx - frame["first_idx"]
    ref_mask, other_mask = aoa.segment_masks(n_seg, args.aoa)
    if (args.theta is not None or args.other_noise or args.other_gain is not None) \
            and not args.aoa:
        raise SystemExit("--theta, --other-noise and --other-gain need --aoa")
    if args.theta is not None and args.ant_sel is None:
        raise SystemExit("--theta needs --ant-sel")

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
    if args.theta is not None:
        samples = two_port_record(frame, key, v, n_seg, sfd_model, args.theta, args.ant_sel,
                                  args.snr, rng)
        write_samples(args.vec / "samples.txt", samples)
    if args.other_noise:
        samples = other_noise_record(samples, sfd_model, n_seg, other_mask, rng)
        write_samples(args.vec / "samples.txt", samples)
    if args.other_gain is not None:
        samples = other_gain_record(samples, sfd_model, n_seg, other_mask, args.other_gain)
        write_samples(args.vec / "samples.txt", samples)
    correlation, energy = sts_correlate(samples, sfd_model, chips, n_seg, ref_mask)
    other, energy_other = sts_correlate(samples, sfd_model, chips, n_seg, other_mask)
    result = sts_first_path(correlation, energy, thresh, floor)

    shift = int(rng.integers(0, INDEX_MOD)) if args.shift is None else args.shift
    drift = int(rng.integers(-DRIFT_LIMIT, DRIFT_LIMIT + 1)) if args.drift is None else args.drift
    ant_delay = int(rng.integers(0, 1 << 16))
    fp_offset = int(rng.integers(0, FP_LIMIT + 1)) if args.fp_offset is None else args.fp_offset
    sfd_port = (sfd_idx + shift) % INDEX_MOD
    ant_sel = ant_delay % 2 if args.ant_sel is None else args.ant_sel
    lag = aoa.lag_fields(correlation, other, energy_other, result.peak_lag, ant_sel, thresh)

    if result.found:
        ts_sts = sts_time(sfd_port, result, drift, n_seg, ant_delay, ref_mask) % TIME_MOD
    else:
        ts_sts = int(rng.integers(0, TIME_MOD))
    ts = (ts_sts - args.offset) % TIME_MOD
    check = sts_check(result, ts_sts, ts, args.tol, args.min_qual, not args.ts_invalid,
                      fp_offset, not args.not_ok)

    values = dict(
        n_seg=n_seg, sts_seg=frame["sts_seg"], thresh=thresh, floor=floor,
        first_idx=frame["first_idx"], sfd_idx=sfd_idx, samples=len(samples),
        shift=shift, phase=int(rng.integers(0, 3)), drift=drift, ant_delay=ant_delay,
        ts=ts, ts_invalid=int(args.ts_invalid), fp_offset=fp_offset, tol=args.tol,
        min_qual=args.min_qual, ok=int(not args.not_ok),
        key=f"{rx_key:032x}", v=f"{v:032x}",
        energy=int(energy), found=int(result.found),
        peak_lag=result.peak_lag if result.found else 0, delta=result.fraction,
        ts_sts=ts_sts, diff=check.diff, quality=check.quality, fail=int(check.fail),
        aoa=int(args.aoa), ant_sel=ant_sel, energy_other=int(energy_other),
        lag_path=int(lag.path), other_ok=int(lag.other_ok), lag0_re=lag.port0[0],
        lag0_im=lag.port0[1], lag1_re=lag.port1[0], lag1_im=lag.port1[1])
    (args.vec / "case.txt").write_text("".join(f"{k}={val}\n" for k, val in values.items()))
    for name, lags in (("expect.txt", correlation), ("expect_other.txt", other)):
        (args.vec / name).write_text("".join(f"{int(a.real)} {int(a.imag)}\n" for a in lags))
    return 0


if __name__ == "__main__":
    sys.exit(main())
