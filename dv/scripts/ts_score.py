#!/usr/bin/env python3
# ==============================================================================
# ts_score.py : RX timestamp error against the timing targets
# ==============================================================================
"""Score RX timestamps against true SFD-reference times.

The CSV holds one frame per line as "true_time,reported_time" in device-time
units (15.65 ps), each from 0 to 2^40 and either an integer (decimal or
0x-prefixed hex) or a decimal fraction, since a true time need not fall on a
whole unit. One header line of non-numeric
names may come first. The error is the reported time less the true time,
taken modulo 2^40 as a signed value. The script prints the count, mean with
its standard error, RMS and 95th-percentile absolute error in picoseconds and exits 1 when a checked
target is missed, or when the file is missing, empty or has a line that does
not parse. The 95th percentile is the nearest-rank value of the absolute
errors.
"""

import argparse
import csv
import math
import sys
from pathlib import Path

import numpy as np

UNIT_PS = 15.65
TIME_BITS = 40
RMS_TARGET_PS = 100.0
P95_TARGET_PS = 300.0


class ScoreError(Exception):
    pass


def parse_arguments(argv):
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("csv", type=Path, help="CSV of true and reported times")
    parser.add_argument("--check", choices=("both", "rms", "p95"), default="both",
                        help="targets that decide the exit code: rms (single-path run), "
                             "p95 (multipath run) or both (default)")
    parser.add_argument("--frames", type=int, default=None,
                        help="number of frames the run must hold; fewer or more fails")
    return parser.parse_args(argv)


def read_errors(path):
    """Signed errors in device-time units, one per frame."""
    if not path.is_file():
        raise ScoreError(f"{path}: no such file")
    errors = []
    modulus = 1 << TIME_BITS
    with path.open(newline="") as handle:
        for number, row in enumerate(csv.reader(handle), start=1):
            fields = [field.strip() for field in row]
            if not any(fields):
                continue
            if len(fields) != 2:
                raise ScoreError(f"{path}:{number}: expected two fields, got {len(fields)}")
            try:
                true_time, reported = (_parse_time(field) for field in fields)
            except ValueError:
                if number == 1 and not any(_is_number(field) for field in fields):
                    continue
                raise ScoreError(f"{path}:{number}: cannot parse {row!r}") from None
            if not (0 <= true_time < modulus and 0 <= reported < modulus):
                raise ScoreError(f"{path}:{number}: time outside 40 bits")
            error = reported - true_time
            if error >= modulus // 2:
                error -= modulus
            elif error < -(modulus // 2):
                error += modulus
            errors.append(error)
    if not errors:
        raise ScoreError(f"{path}: no frames")
    return np.array(errors, dtype=np.float64)


def _parse_time(text):
    try:
        return int(text, 0)
    except ValueError:
        value = float(text)
    if not math.isfinite(value):
        raise ValueError(text)
    return value


def _is_number(text):
    try:
        float(text)
    except ValueError:
        return False
    return True


def score(errors_units):
    errors = errors_units * UNIT_PS
    magnitude = np.sort(np.abs(errors))
    rank = math.ceil(0.95 * len(magnitude))
    return {
        "frames": len(errors),
        "mean_ps": float(np.mean(errors)),
        "sem_ps": float(np.std(errors, ddof=1) / math.sqrt(len(errors))) if len(errors) > 1
        else float("nan"),
        "rms_ps": float(np.sqrt(np.mean(np.square(errors)))),
        "p95_ps": float(magnitude[rank - 1]),
    }


def main(argv=None):
    args = parse_arguments(argv)
    try:
        errors = read_errors(args.csv)
    except ScoreError as error:
        print(f"FAIL: {error}")
        return 1

    result = score(errors)
    print(f"frames {result['frames']}")
    print(f"mean   {result['mean_ps']:9.1f} ps   standard error {result['sem_ps']:.1f} ps")
    print(f"rms    {result['rms_ps']:9.1f} ps   target {RMS_TARGET_PS:.0f} ps")
    print(f"p95    {result['p95_ps']:9.1f} ps   target {P95_TARGET_PS:.0f} ps")

    failures = []
    if args.frames is not None and result["frames"] != args.frames:
        failures.append(f"{result['frames']} frames where {args.frames} were expected")
    if args.check in ("both", "rms") and not result["rms_ps"] <= RMS_TARGET_PS:
        failures.append("RMS error over target")
    if args.check in ("both", "p95") and not result["p95_ps"] <= P95_TARGET_PS:
        failures.append("95th-percentile error over target")
    for failure in failures:
        print(f"FAIL: {failure}")
    if failures:
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
