#!/usr/bin/env python3
# ==============================================================================
# ber_compare.py : RTL BER against the floating-point receiver
# ==============================================================================
"""Compare the RTL BER with the floating-point receiver at BER 1e-3.

The float CSV is the one that ber_float.py writes with --csv (header line,
then mapping, ebn0_db, bits, errors, ber, header_failures). Each RTL CSV holds
lines of mapping, ebn0_db, bits, errors, frames, header_failures from one run
of tb_targets; runs at the same mapping and point are summed. A frame whose
payload was not delivered counts every payload bit as an error.

For each mapping the float receiver's crossing of 1e-3 is interpolated in
log BER. The RTL meets the target when its BER at 0.5 dB above that point,
interpolated in log BER between the two RTL points around it, is at most
1e-3. A point with no error is taken as half an error for the interpolation.
The RTL crossing and the BER over delivered frames only are printed for
information. Exit status 1 means a miss, a mapping without data, or a
point outside the RTL points.
"""

import argparse
import csv
import math
import sys
from collections import defaultdict
from pathlib import Path

TARGET_BER = 1e-3
MARGIN_DB = 0.5
MAPPINGS = ("qpsk", "16qam")


class CompareError(Exception):
    pass


def read_float(path):
    curves = defaultdict(dict)
    if not path.is_file():
        raise CompareError(f"{path}: no such file")
    with path.open(newline="") as handle:
        for row in csv.DictReader(handle):
            try:
                point = round(float(row["ebn0_db"]), 3)
                curves[row["mapping"]][point] = (int(row["bits"]), int(row["errors"]))
            except (KeyError, ValueError):
                raise CompareError(f"{path}: cannot parse {row!r}") from None
    return curves


def read_rtl(paths):
    curves = defaultdict(lambda: defaultdict(lambda: [0, 0, 0, 0]))
    for path in paths:
        if not path.is_file():
            raise CompareError(f"{path}: no such file")
        with path.open(newline="") as handle:
            for number, row in enumerate(csv.reader(handle), start=1):
                if not row:
                    continue
                try:
                    mapping = row[0]
                    point = round(float(row[1]), 3)
                    counts = [int(field) for field in row[2:6]]
                except (IndexError, ValueError):
                    raise CompareError(f"{path}:{number}: cannot parse {row!r}") from None
                total = curves[mapping][point]
                for index, value in enumerate(counts):
                    total[index] += value
    return curves


def crossing(points):
    """Eb/N0 where the BER last falls through 1e-3, interpolated in log BER."""
    ordered = sorted(points)
    above = [index for index, (_, ber) in enumerate(ordered) if ber > TARGET_BER]
    if not above:
        return None
    index = above[-1]
    if index + 1 == len(ordered):
        return None
    (x0, ber0), (x1, ber1) = ordered[index], ordered[index + 1]
    if ber1 <= 0.0:
        return None
    return x0 + (math.log10(ber0) - math.log10(TARGET_BER)) / (
        math.log10(ber0) - math.log10(ber1)) * (x1 - x0)


def ber_at(points, x):
    """BER at x, interpolated in log BER, or None outside the points."""
    ordered = sorted(points)
    for (x0, ber0), (x1, ber1) in zip(ordered, ordered[1:]):
        if x0 <= x <= x1:
            if ber0 <= TARGET_BER and ber1 <= TARGET_BER:
                return max(ber0, ber1)
            if ber0 > TARGET_BER and ber1 > TARGET_BER:
                return min(ber0, ber1)
            fraction = (x - x0) / (x1 - x0)
            return 10.0 ** (math.log10(ber0) + fraction * (math.log10(ber1) - math.log10(ber0)))
    return None


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--float", type=Path, required=True, dest="float_csv",
                        help="CSV of ber_float.py")
    parser.add_argument("rtl", type=Path, nargs="*", help="CSV files of the RTL runs")
    args = parser.parse_args(argv)

    try:
        float_curves = read_float(args.float_csv)
        rtl_curves = read_rtl(args.rtl)
    except CompareError as error:
        print(f"FAIL: {error}")
        return 1

    failures = []
    for mapping in MAPPINGS:
        print(f"{mapping}:")
        if not float_curves.get(mapping) or not rtl_curves.get(mapping):
            failures.append(f"{mapping}: no float or no RTL points")
            continue
        print(f"  {'Eb/N0 dB':>8}  {'frames':>6}  {'bits':>8}  {'errors':>6}  {'BER':>9}  "
              f"{'lost':>8}  {'delivered':>9}")
        rtl_points = []
        for point, (bits, errors, frames, header_failures) in sorted(
                rtl_curves[mapping].items()):
            ber = max(errors, 0.5) / bits
            lost_bits = header_failures * bits // frames if frames else 0
            delivered = ((errors - lost_bits) / (bits - lost_bits)
                         if bits > lost_bits else math.nan)
            rtl_points.append((point, ber))
            print(f"  {point:8.2f}  {frames:6d}  {bits:8d}  {errors:6d}  {errors / bits:9.2e}  "
                  f"{header_failures:8d}  {delivered:9.2e}")
        float_points = [(point, max(errors, 0.5) / bits)
                        for point, (bits, errors) in float_curves[mapping].items()]
        float_cross = crossing(float_points)
        rtl_cross = crossing(rtl_points)
        if float_cross is None:
            failures.append(f"{mapping}: float receiver does not cross 1e-3 inside its points")
            continue
        print(f"  BER 1e-3: float receiver {float_cross:.2f} dB, RTL "
              + (f"{rtl_cross:.2f} dB" if rtl_cross is not None else "not crossed inside its points"))
        check = float_cross + MARGIN_DB
        ber = ber_at(rtl_points, check)
        if ber is None:
            failures.append(f"{mapping}: {check:.2f} dB is outside the RTL points")
        elif ber <= TARGET_BER:
            print(f"  met: RTL BER {ber:.2e} at {check:.2f} dB")
        else:
            failures.append(f"{mapping}: RTL BER {ber:.2e} at {check:.2f} dB, over {TARGET_BER:g}")
    for failure in failures:
        print(f"FAIL: {failure}")
    if failures:
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
