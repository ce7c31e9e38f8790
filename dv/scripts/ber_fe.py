#!/usr/bin/env python3
# ==============================================================================
# ber_fe.py : float receiver on the recorded front-end output
# ==============================================================================
"""Decode every frame of a target-rate5-fe run from its ADC samples and from
B's front-end output, and count the failed frames against the RTL's.

A run folder holds frames.csv, the payload files, frame_<n>.adc and fe.rec,
one line per clock with the index of lane 0, the real and imaginary part of
each of the three lanes in front-end units (four per ADC step), the NCO
phase of each lane and the DC estimate of each rail that those samples
took. B is reset before every frame, so the index of fe.rec starts again at
each frame, and frame n takes the front-end samples at the device times of
its ADC record. All decodes follow pilots 4, 8 and 12 alone, as the rake
does, so that the front end's held DC estimate, which despreads onto pilot
0 only, moves none of them. The front-end output is derotated by B's NCO,
and the float receiver takes its small residual carrier as sampling drift,
which holds at 0 ppm only.

The front end is also computed here from the ADC samples, the phases and
the DC estimates, with the RTL's table, products and rounding. At the
RTL's 8-bit output it must give the recorded samples exactly, and it is
then decoded with a 9-bit output (limit 255 at four units per ADC step)
and a 10-bit output (limit 511 at eight units per ADC step). The results
go to fe.csv in each folder. Exit status 1 means a record that cannot be
read or matched, or a computed front end that differs from the record.
"""

import argparse
import concurrent.futures
import csv
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from ber_float import (CRC_FLAG, TIME_STEP, RecordError, count_errors, header_good,  # noqa: E402
                       read_adc, read_folder)
from mub_model.rx_float import receive_frame  # noqa: E402

FE_SCALE = 4
PILOTS = (4, 8, 12)
ROM_W = 11
ROM = np.array([round(2047 * np.sin(np.pi / 2 * (a + 0.5) / 256)) for a in range(256)])
WIDER = {"fe9": (4, 255), "fe10": (8, 511)}
FIELDS = ["frame", "rtl_crc_ok", "adc_crc_ok", "fe_crc_ok", "fe9_crc_ok", "fe10_crc_ok",
          "adc_errors", "fe_errors", "adc_weakest", "fe_weakest", "fe_missing", "adc_file"]


# ------------------------------------------------------------------------------
# Front-end record
# ------------------------------------------------------------------------------
def read_fe(path):
    """Segments of (first index, samples), one per stretch between resets."""
    try:
        data = np.fromfile(path, sep=" ", dtype=np.int64)
    except (OSError, ValueError) as error:
        raise RecordError(f"{path}: {error}") from None
    if data.size == 0 or data.size % 12:
        raise RecordError(f"{path}: not lines of an index, three complex samples, three "
                          f"phases and two DC estimates")
    data = data.reshape(-1, 12)
    index = data[:, 0]
    values = (data[:, 1:7:2] + 1j * data[:, 2:7:2]).reshape(-1)
    phases = data[:, 7:10].reshape(-1)
    dc = np.repeat(data[:, 10] + 1j * data[:, 11], 3)
    cuts = np.concatenate([[0], np.where(np.diff(index) < 0)[0] + 1, [len(index)]])
    segments = []
    for start, stop in zip(cuts[:-1], cuts[1:]):
        if np.any(np.diff(index[start:stop]) != 3):
            raise RecordError(f"{path}: index does not step by three at line {start + 1}")
        part = slice(3 * start, 3 * stop)
        segments.append((int(index[start]), values[part], phases[part], dc[part]))
    return segments


def fe_samples(segments, position, times):
    """Front-end samples, phases and DC estimates at the ADC record's device
    times, taken from the first segment at or after position that covers
    the record's start. Returns (samples, phases, DC estimates, next
    position, mask of the samples within the segment)."""
    wanted = times // TIME_STEP
    for k in range(position, len(segments)):
        first, values, phases, dc = segments[k]
        if first <= wanted[0] < first + len(values) and len(values) > len(wanted) // 2:
            offset = wanted - first
            inside = offset < len(values)
            taken = [np.zeros(len(wanted), dtype=array.dtype) for array in (values, phases, dc)]
            for target, array in zip(taken, (values, phases, dc)):
                target[inside] = array[offset[inside]]
            return (*taken, k + 1, inside)
    raise RecordError("no front-end segment covers the frame")


def front_end(adc, phases, dc, scale, limit):
    """The front end's DC removal and derotation at a given output scale and
    limit, as integers of that scale."""
    def clip(value):
        return np.clip(value, -limit, limit)

    value = clip(scale * adc.real.astype(np.int64) - (scale // FE_SCALE) * dc.real.astype(np.int64))
    value_im = clip(scale * adc.imag.astype(np.int64)
                    - (scale // FE_SCALE) * dc.imag.astype(np.int64))
    quadrant = (phases >> 30) & 3
    address = (phases >> 22) & 255
    sin_part = ROM[address]
    cos_part = ROM[255 - address]
    sin = np.choose(quadrant, [sin_part, cos_part, -sin_part, -cos_part])
    cos = np.choose(quadrant, [cos_part, -sin_part, -cos_part, sin_part])
    half = 1 << (ROM_W - 1)
    real = clip((value * cos + value_im * sin + half) >> ROM_W)
    imag = clip((value_im * cos - value * sin + half) >> ROM_W)
    return real + 1j * imag


# ------------------------------------------------------------------------------
# Decoding
# ------------------------------------------------------------------------------
def decode(samples, row, payload):
    result, _ = receive_frame(samples, int(row["n_rep"]),
                              carrier_ratio=float(row["carrier_ratio"]), pilot_positions=PILOTS)
    errors, lost = count_errors(result, payload)
    weakest = ""
    if not lost and result.payload_llr is not None:
        magnitude = np.abs(result.payload_llr[:8 * len(payload)])
        weakest = f"{magnitude.min() / max(np.median(magnitude), 1e-12):.4f}"
    return int(header_good(result) and result.crc_ok), errors, weakest


def decode_task(task):
    folder, row, adc, fe, wider, missing = task
    adc_ok, adc_errors, adc_weakest = decode(adc, row, row["payload"])
    fe_ok, fe_errors, fe_weakest = decode(fe, row, row["payload"])
    wider_ok = {name: decode(samples, row, row["payload"])[0] for name, samples in wider.items()}
    rtl_lost = int(row["rtl_lost"])
    return {"frame": int(row["frame"]),
            "rtl_crc_ok": int(not rtl_lost and not int(row["flags"]) & CRC_FLAG),
            "adc_crc_ok": adc_ok, "fe_crc_ok": fe_ok, "fe9_crc_ok": wider_ok["fe9"],
            "fe10_crc_ok": wider_ok["fe10"], "adc_errors": adc_errors, "fe_errors": fe_errors,
            "adc_weakest": adc_weakest, "fe_weakest": fe_weakest, "fe_missing": missing,
            "adc_file": row["adc_file"]}


def folder_tasks(folder):
    rows = read_folder(folder)
    segments = read_fe(folder / "fe.rec")
    tasks, position = [], 0
    for row in rows:
        data = np.fromfile(folder / row["adc_file"], sep=" ", dtype=np.int64).reshape(-1, 3)
        adc = data[:, 1] + 1j * data[:, 2]
        try:
            fe, phases, dc, position, inside = fe_samples(segments, position, data[:, 0])
        except RecordError as error:
            raise RecordError(f"{folder}, frame {row['frame']}: {error}") from None
        computed = front_end(adc, phases, dc, FE_SCALE, 127)
        differ = int(np.count_nonzero(computed[inside] != fe[inside]))
        if differ:
            raise RecordError(f"{folder}, frame {row['frame']}: the computed front end differs "
                              f"from the record in {differ} samples")
        wider = {}
        for name, (scale, limit) in WIDER.items():
            samples = front_end(adc, phases, dc, scale, limit) / scale
            samples[~inside] = 0
            wider[name] = samples
        tasks.append((folder, row, adc, fe / FE_SCALE, wider,
                      int(np.count_nonzero(~inside))))
    return tasks


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("folders", nargs="+", type=Path, help="run folders of target-rate5-fe")
    parser.add_argument("--jobs", type=int, default=1)
    args = parser.parse_args(argv)

    try:
        tasks = [task for folder in args.folders for task in folder_tasks(folder)]
    except RecordError as error:
        print(f"ERROR: {error}")
        return 1
    with concurrent.futures.ProcessPoolExecutor(max_workers=args.jobs) as pool:
        rows = list(pool.map(decode_task, tasks, chunksize=1))

    by_folder = {}
    for task, row in zip(tasks, rows):
        by_folder.setdefault(task[0], []).append(row)
    for folder, folder_rows in by_folder.items():
        with (folder / "fe.csv").open("w", newline="") as handle:
            writer = csv.DictWriter(handle, fieldnames=FIELDS)
            writer.writeheader()
            writer.writerows(folder_rows)

    # Failed frames of each receiver and their overlaps
    print(f"{'run':40s}  {'frame':>5}  {'RTL':>4}  {'ADC':>4}  {'FE':>4}  {'FE9':>4}  "
          f"{'FE10':>4}  {'ADC weakest':>11}  {'FE weakest':>10}")
    for folder, folder_rows in by_folder.items():
        for row in folder_rows:
            keys = ("rtl_crc_ok", "adc_crc_ok", "fe_crc_ok", "fe9_crc_ok", "fe10_crc_ok")
            if not all(row[key] for key in keys):
                print(f"{folder.name:40s}  {row['frame']:5d}  "
                      + "  ".join(f"{'ok' if row[key] else 'bad':>4}" for key in keys)
                      + f"  {row['adc_weakest']:>11}  {row['fe_weakest']:>10}")
    count = lambda test: sum(1 for row in rows if test(row))  # noqa: E731
    print(f"frames {len(rows)}: RTL failed {count(lambda r: not r['rtl_crc_ok'])}, "
          f"float from the ADC samples {count(lambda r: not r['adc_crc_ok'])}, "
          f"float from the front-end output {count(lambda r: not r['fe_crc_ok'])}, "
          f"from a 9-bit output {count(lambda r: not r['fe9_crc_ok'])}, "
          f"from a 10-bit output {count(lambda r: not r['fe10_crc_ok'])}")
    rtl_only = [r for r in rows if not r["rtl_crc_ok"] and r["adc_crc_ok"]]
    fails = {key: sum(1 for row in rtl_only if not row[key])
             for key in ("fe_crc_ok", "fe9_crc_ok", "fe10_crc_ok")}
    print(f"RTL failed and float from the ADC samples decoded: {len(rtl_only)}, of which the "
          f"float failed {fails['fe_crc_ok']} from the front-end output, "
          f"{fails['fe9_crc_ok']} from a 9-bit output and {fails['fe10_crc_ok']} from a 10-bit "
          f"output")
    missing = sum(row["fe_missing"] for row in rows)
    if missing:
        print(f"{missing} ADC samples past the end of their front-end segment were taken as zero")
    return 0


if __name__ == "__main__":
    sys.exit(main())
