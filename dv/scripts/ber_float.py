#!/usr/bin/env python3
# ==============================================================================
# ber_float.py : floating-point receiver BER over a three-tap channel
# ==============================================================================
"""Measure the payload BER of the floating-point receiver model.

Each frame has its own seed, drawn from (--seed, rate code, point, frame), which
sets the payload, the tap phases of the three-tap channel (delays 0, 3 and 8
samples at 0, -3 and -6 dB, unit total power) and the noise. Timing and taps
are known to the receiver, which runs one finger per tap. Eb/N0 is the mean
received power per sample of the payload section, times 4,096 samples per
CCDM block, over the payload bits per block, against the complex noise
variance per sample. Pilot and CCDM overhead is therefore inside Eb.

The script prints one line per point and the Eb/N0 at a BER of 1e-3,
interpolated in log BER, and exits 1 when that crossing is not inside the
points measured.
"""

import argparse
import csv
import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from mub_model import framing, transmit  # noqa: E402
from mub_model.channel import add_noise, apply_taps, three_tap_channel  # noqa: E402
from mub_model.mapping import RATES  # noqa: E402
from mub_model.rx_float import hard_bits, receive  # noqa: E402

TARGET_BER = 1e-3
MAPPINGS = {"qpsk": 3, "16qam": 4}
DEFAULT_POINTS = {"qpsk": "4:14:1", "16qam": "8:18:1"}


def parse_points(text):
    if ":" in text:
        start, stop, step = (float(part) for part in text.split(":"))
        return list(np.arange(start, stop + step / 2, step))
    return [float(part) for part in text.split(",")]


def parse_arguments(argv):
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--mapping", choices=sorted(MAPPINGS), action="append",
                        help="mapping to measure (repeatable, default both)")
    parser.add_argument("--ebn0", default=None,
                        help="Eb/N0 points in dB, as start:stop:step or a comma list "
                             "(default 4:14:1 for QPSK, 8:18:1 for 16-QAM)")
    parser.add_argument("--frames", type=int, default=20, help="frames per point")
    parser.add_argument("--len", type=int, default=500, dest="length",
                        help="payload octets per frame")
    parser.add_argument("--nrep", type=int, default=16, help="preamble pairs")
    parser.add_argument("--seed", type=int, default=1, help="base seed")
    parser.add_argument("--chip-samples", type=int, choices=(1, 2), default=1,
                        help="samples per chip kept by each finger")
    parser.add_argument("--csv", type=Path, default=None, help="write the points to this CSV")
    return parser.parse_args(argv)


def run_frame(rate, length, n_rep, ebn0_db, seed, chip_samples):
    """Return (bit errors, bits, header failed) of one frame."""
    rng = np.random.default_rng(seed)
    payload = rng.integers(0, 256, length, dtype=np.uint8).tobytes()
    frame = transmit(rate, b"", payload, n_rep)

    # Noise from Eb/N0
    data_start = frame.sfd_offset + framing.BLOCK_SAMPLES * frame.n_header
    signal_power = float(np.mean(np.abs(frame.samples[data_start:]) ** 2))
    bit_energy = signal_power * framing.BLOCK_SAMPLES / RATES[rate].bits_per_block
    noise_var = bit_energy / 10.0 ** (ebn0_db / 10.0)

    # Channel and receiver
    taps = three_tap_channel(rng)
    received = add_noise(apply_taps(frame.samples, taps), noise_var, rng)
    result = receive(received, frame.sfd_offset, taps, chip_samples=chip_samples,
                     known_header=(rate, 0, length))

    sent = framing.octets_to_bits(payload)
    decided = hard_bits(result.payload_llr[:len(sent)])
    errors = int(np.count_nonzero(sent != decided))
    return errors, len(sent), not (result.header_valid and result.hcs_ok)


def crossing(points, target):
    """Eb/N0 where the BER falls through target, interpolated in log BER."""
    for (x0, ber0), (x1, ber1) in zip(points, points[1:]):
        if ber0 >= target > ber1:
            if ber1 == 0.0:
                return None
            fraction = (math.log10(ber0) - math.log10(target)) / (math.log10(ber0)
                                                                   - math.log10(ber1))
            return x0 + fraction * (x1 - x0)
    return None


def main(argv=None):
    args = parse_arguments(argv)
    mappings = args.mapping or sorted(MAPPINGS, reverse=True)
    rows = []
    missing = []

    for name in mappings:
        rate = MAPPINGS[name]
        points = parse_points(args.ebn0 or DEFAULT_POINTS[name])
        curve = []
        print(f"{name}: rate code {rate}, {args.frames} frames of {args.length} octets per point")
        print(f"  {'Eb/N0 dB':>8}  {'bits':>9}  {'errors':>7}  {'BER':>9}  {'hdr fail':>8}")
        for index, ebn0 in enumerate(points):
            errors = bits = header_failures = 0
            for frame_index in range(args.frames):
                seed = [args.seed, rate, index, frame_index]
                frame_errors, frame_bits, header_failed = run_frame(
                    rate, args.length, args.nrep, ebn0, seed, args.chip_samples)
                errors += frame_errors
                bits += frame_bits
                header_failures += header_failed
            ber = errors / bits
            curve.append((ebn0, ber))
            rows.append((name, ebn0, bits, errors, ber, header_failures))
            print(f"  {ebn0:8.2f}  {bits:9d}  {errors:7d}  {ber:9.2e}  {header_failures:8d}")

        point = crossing(curve, TARGET_BER)
        if point is None:
            print("  BER 1e-3 not crossed between measured points")
            missing.append(name)
        else:
            print(f"  BER 1e-3 at Eb/N0 {point:.2f} dB")

    if args.csv:
        with args.csv.open("w", newline="") as handle:
            writer = csv.writer(handle)
            writer.writerow(["mapping", "ebn0_db", "bits", "errors", "ber", "header_failures"])
            writer.writerows(rows)

    return 1 if missing else 0


if __name__ == "__main__":
    sys.exit(main())
