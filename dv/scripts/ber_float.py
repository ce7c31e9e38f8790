#!/usr/bin/env python3
# ==============================================================================
# ber_float.py : floating-point receiver on recorded BER frames
# ==============================================================================
"""Run the floating-point receiver on the frames that a BER run recorded.

A record folder holds frames.csv, the payload files and one frame_<n>.adc per
frame (device time, in-phase and quadrature value of every ADC sample at
device B). Every frame is decoded from exactly those samples, and once more
with Gaussian noise added so that the noise at the ADC rises by the margin.
A frame that is not acquired, or whose PHY header or HCS fails, counts all
its payload bits as errors, as in the testbench. The results go to
float.csv in each folder.
"""

import argparse
import concurrent.futures
import csv
import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from mub_model import framing, transmit  # noqa: E402
from mub_model.channel import add_noise, apply_taps, three_tap_channel  # noqa: E402
from mub_model.mapping import RATES  # noqa: E402
from mub_model.rx_float import receive_frame  # noqa: E402

TARGET_BER = 1e-3
MAPPINGS = {"qpsk": 3, "16qam": 4}
DEFAULT_POINTS = {"qpsk": "4:14:1", "16qam": "8:18:1"}
TIME_STEP = 64
LEAD_SAMPLES = 4096
CRC_FLAG = 0x0002
OUTPUT_FIELDS = ["frame", "mapping", "ebn0_db", "ppm_a", "ppm_b", "bits", "rtl_errors", "rtl_lost",
                 "rtl_crc_ok", "float_errors", "float_lost", "float_crc_ok", "margin_db",
                 "margin_errors", "margin_lost", "sfd_pair", "carrier_step", "drift_ppm",
                 "gain_settled", "weakest", "model_decode", "payload_file", "adc_file"]


class RecordError(Exception):
    pass


# ------------------------------------------------------------------------------
# Error counting
# ------------------------------------------------------------------------------
def count_errors(result, payload):
    """Bit errors of one decoded frame and whether its payload was lost."""
    bits = 8 * len(payload)
    if not header_good(result):
        return bits, True
    sent = framing.octets_to_bits(payload)
    got = framing.octets_to_bits(result.payload[:len(payload)])
    errors = int(np.count_nonzero(sent[:len(got)] != got)) + (len(sent) - len(got))
    return errors, False


def header_good(result):
    return result is not None and result.header_valid and result.hcs_ok


# ------------------------------------------------------------------------------
# Recorded frames
# ------------------------------------------------------------------------------
def read_adc(path):
    """Complex samples and device time of the first sample."""
    try:
        data = np.fromfile(path, sep=" ", dtype=np.int64)
    except (OSError, ValueError) as error:
        raise RecordError(f"{path}: {error}") from None
    if data.size == 0 or data.size % 3:
        raise RecordError(f"{path}: not lines of time, in-phase and quadrature")
    data = data.reshape(-1, 3)
    if np.any(np.diff(data[:, 0]) != TIME_STEP):
        raise RecordError(f"{path}: samples are not contiguous")
    return data[:, 1] + 1j * data[:, 2], int(data[0, 0])


def read_payload(path):
    if not path.is_file():
        raise RecordError(f"{path}: no such payload file")
    return bytes(int(line, 16) for line in path.read_text().split())


def read_folder(folder):
    """Rows of frames.csv, each with its payload."""
    frames_path = folder / "frames.csv"
    if not frames_path.is_file():
        raise RecordError(f"{folder}: no frames.csv")
    with frames_path.open(newline="") as handle:
        rows = list(csv.DictReader(handle))
    if not rows:
        raise RecordError(f"{frames_path}: no frames")
    payloads = {}
    for row in rows:
        name = row.get("payload_file") or "payload.hex"
        if name not in payloads:
            payloads[name] = read_payload(folder / name)
        row["payload"] = payloads[name]
    return rows


def decode_record(task):
    """Float receiver results of one recorded frame, as a row of float.csv."""
    folder, row, margin_db = task
    payload = row["payload"]
    try:
        frame = int(row["frame"])
        n_rep = int(row["n_rep"])
        noise_var = float(row["noise_var"])
        gain_db = float(row["gain_db"])
        gain_change_time = float(row["gain_change_time"])
        carrier_ratio = float(row["carrier_ratio"])
        flags = int(row["flags"])
        samples, first_time = read_adc(folder / row["adc_file"])
    except (KeyError, ValueError) as error:
        raise RecordError(f"{folder}/frames.csv: cannot parse {row!r} ({error})") from None

    result, acquisition = receive_frame(samples, n_rep, carrier_ratio=carrier_ratio)
    float_errors, float_lost = count_errors(result, payload)

    # Smallest soft value of the payload, relative to the median
    weakest = ""
    if not float_lost and result.payload_llr is not None:
        magnitude = np.abs(result.payload_llr[:8 * len(payload)])
        weakest = f"{magnitude.min() / max(np.median(magnitude), 1e-12):.4f}"

    # Same samples, noise raised by the margin
    margin = dict.fromkeys(("margin_db", "margin_errors", "margin_lost"), "")
    if margin_db is not None:
        extra_var = noise_var * 10.0 ** (gain_db / 10.0) * (10.0 ** (margin_db / 10.0) - 1.0)
        rng = np.random.default_rng([frame, round(100.0 * float(row["ebn0_db"])) + 10000,
                                     len(samples)])
        raised, _ = receive_frame(add_noise(samples, extra_var, rng), n_rep,
                                  carrier_ratio=carrier_ratio)
        margin_errors, margin_lost = count_errors(raised, payload)
        margin = {"margin_db": f"{margin_db:.2f}", "margin_errors": margin_errors,
                  "margin_lost": int(margin_lost)}

    # The amplifier gain must be still from the first estimate pair on. The
    # estimate's start is on the resampled grid.
    settled = ""
    if acquisition is not None:
        estimate_time = first_time + TIME_STEP * acquisition.estimate_start * (
            1.0 + acquisition.drift)
        settled = int(gain_change_time < estimate_time)
    rtl_lost = int(row["rtl_lost"])
    return {
        "frame": frame,
        "mapping": row["mapping"],
        "ebn0_db": row["ebn0_db"],
        "ppm_a": row.get("ppm_a", "0"),
        "ppm_b": row.get("ppm_b", "0"),
        "bits": int(row["bits"]),
        "rtl_errors": int(row["rtl_errors"]),
        "rtl_lost": rtl_lost,
        "rtl_crc_ok": int(not rtl_lost and not flags & CRC_FLAG),
        "float_errors": float_errors,
        "float_lost": int(float_lost),
        "float_crc_ok": int(header_good(result) and result.crc_ok),
        **margin,
        "sfd_pair": "" if acquisition is None else acquisition.sfd_pair,
        "carrier_step": "" if acquisition is None else f"{acquisition.carrier_step:.3e}",
        "drift_ppm": "" if acquisition is None else f"{1e6 * acquisition.drift:.4f}",
        "gain_settled": settled,
        "weakest": weakest,
        "model_decode": row.get("model_decode", ""),
        "payload_file": row.get("payload_file", "payload.hex"),
        "adc_file": row["adc_file"],
    }


def run_records(folders, margin_db, jobs):
    """Decode every recorded frame; returns {folder: rows}."""
    tasks = []
    for folder in folders:
        tasks += [(folder, row, margin_db) for row in read_folder(folder)]
    results = {folder: [] for folder in folders}
    if jobs > 1:
        with concurrent.futures.ProcessPoolExecutor(max_workers=jobs) as pool:
            rows = list(pool.map(decode_record, tasks))
    else:
        rows = [decode_record(task) for task in tasks]
    for task, row in zip(tasks, rows):
        results[task[0]].append(row)
    for folder, rows in results.items():
        with (folder / "float.csv").open("w", newline="") as handle:
            writer = csv.DictWriter(handle, fieldnames=OUTPUT_FIELDS)
            writer.writeheader()
            writer.writerows(rows)
    return results


def report_records(results, margin_db):
    """Print one line per folder and the totals; returns the totals."""
    totals = dict.fromkeys(("frames", "bits", "rtl", "float", "margin", "unsettled"), 0)
    margin_text = "no margin" if margin_db is None else f"float -{margin_db:.1f} dB"
    print(f"{'folder':40s}  {'frames':>6}  {'bits':>8}  {'RTL':>6}  {'float':>6}  "
          f"{margin_text:>13}")
    for folder, rows in results.items():
        sums = {key: sum(row[key] or 0 for row in rows)
                for key in ("bits", "rtl_errors", "float_errors", "margin_errors")}
        print(f"{folder.name:40s}  {len(rows):6d}  {sums['bits']:8d}  {sums['rtl_errors']:6d}  "
              f"{sums['float_errors']:6d}  {sums['margin_errors']:13d}")
        totals["frames"] += len(rows)
        totals["bits"] += sums["bits"]
        totals["rtl"] += sums["rtl_errors"]
        totals["float"] += sums["float_errors"]
        totals["margin"] += sums["margin_errors"]
        totals["unsettled"] += sum(1 for row in rows if row["gain_settled"] == 0)
    print(f"total: {totals['frames']} frames, {totals['bits']} bits, RTL {totals['rtl']} errors, "
          f"float {totals['float']} errors"
          + ("" if margin_db is None
             else f", float at noise +{margin_db:.2f} dB {totals['margin']} errors"))
    if totals["unsettled"]:
        print(f"{totals['unsettled']} frames had a gain step after the first estimate pair")
    return totals


# ------------------------------------------------------------------------------
# Synthetic frames
# ------------------------------------------------------------------------------
def parse_points(text):
    if ":" in text:
        start, stop, step = (float(part) for part in text.split(":"))
        return list(np.arange(start, stop + step / 2, step))
    return [float(part) for part in text.split(",")]


def run_frame(rate, length, n_rep, ebn0_db, seed, chip_samples=1):
    """Return (bit errors, bits, header failed) of one synthetic frame."""
    rng = np.random.default_rng(seed)
    payload = rng.integers(0, 256, length, dtype=np.uint8).tobytes()
    frame = transmit(rate, b"", payload, n_rep)
    padded = np.concatenate([np.zeros(LEAD_SAMPLES), frame.samples, np.zeros(LEAD_SAMPLES)])

    # Noise from Eb/N0
    data_start = LEAD_SAMPLES + frame.sfd_offset + framing.BLOCK_SAMPLES * frame.n_header
    data_end = data_start + framing.BLOCK_SAMPLES * frame.n_payload
    signal_power = float(np.mean(np.abs(padded[data_start:data_end]) ** 2))
    bit_energy = signal_power * framing.BLOCK_SAMPLES / RATES[rate].bits_per_block
    noise_var = bit_energy / 10.0 ** (ebn0_db / 10.0)

    received = add_noise(apply_taps(padded, three_tap_channel(rng)), noise_var, rng)
    result, _ = receive_frame(received, n_rep, chip_samples=chip_samples)
    errors, lost = count_errors(result, payload)
    return errors, 8 * length, lost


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


def run_synthetic(args):
    missing = []
    for name in args.mapping or sorted(MAPPINGS, reverse=True):
        rate = MAPPINGS[name]
        curve = []
        print(f"{name}: rate code {rate}, {args.frames} frames of {args.length} octets per point")
        print(f"  {'Eb/N0 dB':>8}  {'bits':>9}  {'errors':>7}  {'BER':>9}  {'lost':>4}")
        for index, ebn0 in enumerate(parse_points(args.ebn0 or DEFAULT_POINTS[name])):
            errors = bits = lost = 0
            for frame_index in range(args.frames):
                frame_errors, frame_bits, frame_lost = run_frame(
                    rate, args.length, args.nrep, ebn0, [args.seed, rate, index, frame_index])
                errors += frame_errors
                bits += frame_bits
                lost += frame_lost
            curve.append((ebn0, errors / bits))
            print(f"  {ebn0:8.2f}  {bits:9d}  {errors:7d}  {errors / bits:9.2e}  {lost:4d}")
        point = crossing(curve, TARGET_BER)
        if point is None:
            print("  BER 1e-3 not crossed between measured points")
            missing.append(name)
        else:
            print(f"  BER 1e-3 at Eb/N0 {point:.2f} dB")
    return 1 if missing else 0


# ------------------------------------------------------------------------------
# Main
# ------------------------------------------------------------------------------
def parse_arguments(argv):
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--records", type=Path, nargs="+", help="record folders of BER runs")
    parser.add_argument("--margin", type=float, default=0.5,
                        help="noise rise in dB of the second decode (default 0.5)")
    parser.add_argument("--no-margin", action="store_true",
                        help="leave out the second decode")
    parser.add_argument("--check", action="store_true",
                        help="exit 1 when the RTL has more errors than the float receiver "
                             "at the raised noise, or when the float receiver has fewer than "
                             "--min-errors there")
    parser.add_argument("--min-errors", type=int, default=20,
                        help="fewest float errors at the raised noise for --check")
    parser.add_argument("--jobs", type=int, default=1, help="parallel decodes")
    parser.add_argument("--synthetic", action="store_true",
                        help="run on the model's own channel instead of records")
    parser.add_argument("--mapping", choices=sorted(MAPPINGS), action="append",
                        help="mapping of the synthetic run (repeatable, default both)")
    parser.add_argument("--ebn0", default=None,
                        help="Eb/N0 points of the synthetic run, as start:stop:step or a list")
    parser.add_argument("--frames", type=int, default=20, help="synthetic frames per point")
    parser.add_argument("--len", type=int, default=500, dest="length",
                        help="payload octets per synthetic frame")
    parser.add_argument("--nrep", type=int, default=16, help="preamble pairs of synthetic frames")
    parser.add_argument("--seed", type=int, default=1, help="base seed of the synthetic run")
    args = parser.parse_args(argv)
    if not args.synthetic and not args.records:
        parser.error("give record folders with --records, or --synthetic")
    return args


def main(argv=None):
    args = parse_arguments(argv)
    if args.synthetic:
        return run_synthetic(args)

    margin_db = None if args.no_margin else args.margin
    if args.check and margin_db is None:
        print("FAIL: --check needs the second decode")
        return 1
    try:
        results = run_records(args.records, margin_db, args.jobs)
    except RecordError as error:
        print(f"FAIL: {error}")
        return 1
    totals = report_records(results, margin_db)
    if not args.check:
        return 0
    if totals["margin"] < args.min_errors:
        print(f"FAIL: float receiver at noise +{args.margin:.2f} dB made {totals['margin']} "
              f"errors, fewer than {args.min_errors}, so the point decides nothing")
        return 1
    if totals["rtl"] > totals["margin"]:
        print(f"FAIL: RTL {totals['rtl']} bit errors, float receiver at noise "
              f"+{args.margin:.2f} dB {totals['margin']}")
        return 1
    print(f"PASS: RTL {totals['rtl']} bit errors, float receiver at noise "
          f"+{args.margin:.2f} dB {totals['margin']}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
