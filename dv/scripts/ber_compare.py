#!/usr/bin/env python3
# ==============================================================================
# ber_compare.py : RTL BER against the float receiver, same frames
# ==============================================================================
"""Compare the RTL with the floating-point receiver at BER 1e-3.

The inputs are the float.csv files that ber_float.py writes into the record
folders of the BER runs. Every line is one frame, with the bit errors of the
RTL and of the float receiver on exactly the same ADC samples, and of the
float receiver on those samples with the noise raised by a margin. Frames
at the same mapping, clock offsets and Eb/N0 are summed into one point. A
frame whose payload was not delivered counts every payload bit as an error.

For each mapping and receiver the Eb/N0 at BER 1e-3 is interpolated
linearly in log BER between the last point above 1e-3 and the next point,
a point without errors being taken as half an error. The target is met
when the RTL's crossing lies at most 0.5 dB above the float receiver's. A
5 to 95 % interval of that difference is printed from 1,000 resamplings of
the frames of every point, made alike for both receivers, and decides
nothing. Exit status 1 means a miss, a required condition (mapping and
offsets of devices A and B) without data, or a crossing outside the points.
"""

import argparse
import csv
import math
import sys
from collections import defaultdict
from pathlib import Path

import numpy as np

TARGET_BER = 1e-3
MARGIN_DB = 0.5
CONDITIONS = "qpsk:0:0,16qam:0:0"
RESAMPLINGS = 1000
FIELDS = ("bits", "rtl_errors", "rtl_lost", "float_errors", "float_lost", "margin_errors")


class CompareError(Exception):
    pass


def parse_conditions(text):
    """qpsk:20:-20,16qam:0:0 as [(mapping, ppm_a, ppm_b)]."""
    conditions = []
    for part in text.split(","):
        mapping, ppm_a, ppm_b = part.split(":")
        conditions.append((mapping, float(ppm_a), float(ppm_b)))
    return conditions


def condition_name(condition):
    mapping, ppm_a, ppm_b = condition
    return f"{mapping}, A {ppm_a:+g} ppm, B {ppm_b:+g} ppm"


def read_frames(paths):
    """{(mapping, ppm_a, ppm_b): {ebn0: array of frames x FIELDS}} and the margins seen."""
    frames = defaultdict(lambda: defaultdict(list))
    margins = set()
    for path in paths:
        if not path.is_file():
            raise CompareError(f"{path}: no such file")
        with path.open(newline="") as handle:
            for row in csv.DictReader(handle):
                try:
                    point = round(float(row["ebn0_db"]), 3)
                    condition = (row["mapping"], float(row.get("ppm_a") or 0.0),
                                 float(row.get("ppm_b") or 0.0))
                    frames[condition][point].append([int(row[f]) for f in FIELDS])
                    margins.add(round(float(row["margin_db"]), 3))
                except (KeyError, ValueError):
                    raise CompareError(f"{path}: cannot parse {row!r}") from None
    return ({condition: {point: np.array(rows) for point, rows in points.items()}
             for condition, points in frames.items()}, margins)


def crossing(points):
    """Eb/N0 where the BER last falls through 1e-3, interpolated in log BER."""
    ordered = sorted(points)
    above = [index for index, (_, ber) in enumerate(ordered) if ber > TARGET_BER]
    if not above or above[-1] + 1 == len(ordered):
        return None
    (x0, ber0), (x1, ber1) = ordered[above[-1]], ordered[above[-1] + 1]
    return x0 + (math.log10(ber0) - math.log10(TARGET_BER)) / (
        math.log10(ber0) - math.log10(ber1)) * (x1 - x0)


def curve(points, column):
    """(Eb/N0, BER) of one receiver, half an error where none was seen."""
    bits = FIELDS.index("bits")
    return [(x, max(rows[:, column].sum(), 0.5) / rows[:, bits].sum())
            for x, rows in points.items()]


def crossings(points):
    rtl = crossing(curve(points, FIELDS.index("rtl_errors")))
    flt = crossing(curve(points, FIELDS.index("float_errors")))
    return rtl, flt


def interval(points, rng):
    """5 and 95 % points of the crossing difference over resampled frames."""
    differences = []
    for _ in range(RESAMPLINGS):
        drawn = {x: rows[rng.integers(0, len(rows), len(rows))] for x, rows in points.items()}
        rtl, flt = crossings(drawn)
        if rtl is not None and flt is not None:
            differences.append(rtl - flt)
    if len(differences) < RESAMPLINGS // 2:
        return None
    return np.percentile(differences, [5.0, 95.0])


def report(condition, points, margins):
    print(f"{condition_name(condition)}:")
    print(f"  {'Eb/N0 dB':>8}  {'frames':>6}  {'bits':>9}  {'RTL err':>7}  {'RTL BER':>9}  "
          f"{'lost':>4}  {'float err':>9}  {'float BER':>9}  {'lost':>4}  "
          f"{'float -' + '/'.join(f'{m:.1f}' for m in sorted(margins)) + ' dB':>14}")
    for x, rows in sorted(points.items()):
        total = rows.sum(axis=0)
        bits, rtl, rtl_lost, flt, flt_lost, margin = (int(v) for v in total)
        print(f"  {x:8.2f}  {len(rows):6d}  {bits:9d}  {rtl:7d}  {rtl / bits:9.2e}  "
              f"{rtl_lost:4d}  {flt:9d}  {flt / bits:9.2e}  {flt_lost:4d}  {margin:14d}")


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("results", type=Path, nargs="+", help="float.csv files of ber_float.py")
    parser.add_argument("--conditions", default=CONDITIONS,
                        help=f"conditions that must be met, as mapping:ppm_a:ppm_b,... "
                             f"(default {CONDITIONS})")
    args = parser.parse_args(argv)

    try:
        frames, margins = read_frames(args.results)
    except CompareError as error:
        print(f"FAIL: {error}")
        return 1

    rng = np.random.default_rng(1)
    failures = []
    for condition in parse_conditions(args.conditions):
        mapping = condition_name(condition)
        points = frames.get(condition)
        if not points:
            failures.append(f"{mapping}: no frames")
            continue
        report(condition, points, margins)
        rtl, flt = crossings(points)
        if rtl is None or flt is None:
            failures.append(f"{mapping}: BER 1e-3 not crossed inside the points "
                            f"(RTL {rtl}, float {flt})")
            continue
        spread = interval(points, rng)
        print(f"  BER 1e-3: float receiver {flt:.2f} dB, RTL {rtl:.2f} dB, "
              f"RTL needs {rtl - flt:+.2f} dB"
              + (f" (5 to 95 %: {spread[0]:+.2f} to {spread[1]:+.2f} dB)"
                 if spread is not None else ""))
        if rtl - flt <= MARGIN_DB:
            print(f"  met: {rtl - flt:+.2f} dB is within {MARGIN_DB} dB")
        else:
            failures.append(f"{mapping}: RTL needs {rtl - flt:+.2f} dB more than the float "
                            f"receiver, over {MARGIN_DB} dB")
    for failure in failures:
        print(f"FAIL: {failure}")
    if failures:
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
