#!/usr/bin/env python3
# ==============================================================================
# aoa_targets.py : run list and score of the angle-of-arrival measurement
# ==============================================================================
"""Write the run list of the angle-of-arrival measurement, or score its results.

runs   writes a run_tests.py list with one entry per measurement point, each
       with RUNS seeds of FRAMES frames of tb_sts_targets (+test=aoa). Every
       run first completes a calibration run with LOAD on broadside. The list
       goes to the build folder, not to dv/tests, so that CI does not run it.
score  reads the aoa.csv of every run below a build folder and prints, per
       point, the frames, the AOA_INVALID count, and over the valid frames
       the mean, RMS, 95th percentile and largest magnitude of the angle
       error against the true angle, with the mean and RMS of the PDoA error,
       both in degrees. A second table gives each point's calibration runs.
       It fails when a line cannot be read, a run wrote no file or no
       calibration result, or a point has another number of frames than
       expected.
"""

import argparse
import math
import sys
from pathlib import Path

import yaml

GENERATOR = "python3 dv/scripts/sts_model_vectors.py"
KEY = "3c1d5e7f9a0b2c4d6e8f10213243f5a6"
COUNTER = "4d55420100000c1a0000000000020000"
SPACING = 0.5
UNITS = 65536
FLAG_AOA_INVALID = 8

# name, SNR per sample (dB), STS_SEG code, frame port
POINTS = [
    ("m5_n2_p0", -5.0, 1, 0),
    ("m5_n2_p1", -5.0, 1, 1),
    ("m5_n4_p0", -5.0, 2, 0),
    ("m5_n4_p1", -5.0, 2, 1),
    ("m15_n2_p0", -15.0, 1, 0),
    ("m15_n2_p1", -15.0, 1, 1),
    ("m15_n4_p0", -15.0, 2, 0),
    ("m15_n4_p1", -15.0, 2, 1),
]
COLUMNS = ["point", "seed", "kind", "frame", "flags", "clip", "pdoa", "angle", "mag0", "mag1",
           "theta", "offset", "cal"]
INTEGERS = ["seed", "frame", "clip", "pdoa", "angle", "mag0", "mag1", "cal"]


# ------------------------------------------------------------------------------
# Run list
# ------------------------------------------------------------------------------
def run_list(runs, frames, first_seed, log2n, cal_snr):
    entries = []
    for index, (name, snr_db, code, port) in enumerate(POINTS):
        vector = (f"{GENERATOR} tx --key {KEY} --v {COUNTER} --seg {code} --nrep 16 "
                  f"--out {{build}}/vec")
        plusargs = ["+test=aoa", "+vec_dir={build}", "+vec=vec", f"+frames={frames}",
                    "+profile=single", f"+snr_db={snr_db}", f"+cal_snr_db={cal_snr}",
                    f"+aoa_port={port}", f"+aoa_log2n={log2n}", f"+point={name}",
                    "+csv={build}/aoa.csv"]
        seeds = list(range(first_seed + 100 * index, first_seed + 100 * index + runs))
        entries.append({"name": f"target_aoa_{name}", "filelist": "dv/tb/tb_sts_targets.f",
                        "top": "tb_sts_targets", "seeds": seeds, "pre": [vector],
                        "plusargs": plusargs})
    return entries


# ------------------------------------------------------------------------------
# Score
# ------------------------------------------------------------------------------
def read_rows(build):
    rows = []
    errors = []
    runs = sorted(Path(build).glob("target_aoa_*_s*"))
    if not runs:
        errors.append(f"{build}: no runs")
    for entry in runs:
        path = entry / "aoa.csv"
        if not path.exists():
            errors.append(f"{entry.name}: no aoa.csv")
            continue
        for number, line in enumerate(path.read_text().splitlines(), 1):
            fields = line.strip().split(",")
            if len(fields) != len(COLUMNS):
                errors.append(f"{path}:{number}: unparsed line '{line.strip()}'")
                continue
            try:
                row = dict(zip(COLUMNS, fields))
                for key in INTEGERS:
                    row[key] = int(row[key])
                row["flags"] = int(row["flags"], 16)
                row["theta"] = float(row["theta"])
                row["offset"] = float(row["offset"])
            except ValueError:
                errors.append(f"{path}:{number}: unparsed line '{line.strip()}'")
                continue
            if row["kind"] not in ("cal", "angle", "calres"):
                errors.append(f"{path}:{number}: unknown kind '{row['kind']}'")
                continue
            rows.append(row)
    return rows, errors


def wrap(units):
    return (units + UNITS // 2) % UNITS - UNITS // 2


def degrees(units):
    return units * 360.0 / UNITS


def percentile95(values):
    ordered = sorted(abs(v) for v in values)
    return ordered[math.ceil(0.95 * len(ordered)) - 1]


def frame_errors(row):
    """Angle and PDoA errors in degrees of one valid frame."""
    angle_error = degrees(row["angle"]) - row["theta"]
    expected = UNITS * SPACING * math.sin(math.radians(row["theta"]))
    pdoa_error = degrees(wrap(round(row["pdoa"] - expected)))
    return angle_error, pdoa_error


def summary(name, rows):
    count = len(rows)
    invalid = [row for row in rows if row["flags"] >> FLAG_AOA_INVALID & 1]
    valid = [row for row in rows if not row["flags"] >> FLAG_AOA_INVALID & 1]
    line = f"{name:12s} {count:6d} {len(invalid):7d}"
    if not valid:
        return line + "".join(f" {'-':>7s}" for _ in range(6))
    errors = [frame_errors(row) for row in valid]
    angle = [e[0] for e in errors]
    pdoa = [e[1] for e in errors]
    mean = sum(angle) / len(angle)
    rms = math.sqrt(sum(a * a for a in angle) / len(angle))
    pdoa_mean = sum(pdoa) / len(pdoa)
    pdoa_rms = math.sqrt(sum(p * p for p in pdoa) / len(pdoa))
    return (line + f" {mean:7.2f} {rms:7.2f} {percentile95(angle):7.2f} "
            f"{max(abs(a) for a in angle):7.2f} {pdoa_mean:7.2f} {pdoa_rms:7.2f}")


def calibration_summary(name, results):
    errors = [degrees(wrap(row["pdoa"] - round(row["offset"] * UNITS / 360.0)))
              for row in results]
    frames = [row["frame"] for row in results]
    coherence = [row["angle"] for row in results]
    return (f"{name:12s} {len(results):5d} {min(frames):6d} {max(frames):6d} "
            f"{max(abs(e) for e in errors):9.2f} {min(coherence):9d}")


def score(build, frames, runs):
    rows, errors = read_rows(build)
    names = [point[0] for point in POINTS]
    print(f"{'point':12s} {'frames':>6s} {'invalid':>7s} {'mean':>7s} {'rms':>7s} {'p95':>7s} "
          f"{'max':>7s} {'pdoa':>7s} {'pdoa':>7s}")
    print("(angle error of the valid frames in degrees: mean, RMS, 95th percentile and largest "
          "magnitude; PDoA error mean and RMS in degrees of phase)")
    for name in names:
        point_rows = [row for row in rows if row["point"] == name and row["kind"] == "angle"]
        if not point_rows:
            errors.append(f"{name}: no frames")
            continue
        if frames and len(point_rows) != frames:
            errors.append(f"{name}: {len(point_rows)} frames, expected {frames}")
        print(summary(name, point_rows))

    print()
    print(f"{'point':12s} {'runs':>5s} {'frames':>6s} {'to':>6s} {'MEAN err':>9s} "
          f"{'coherence':>9s}")
    print("(calibration runs: frames sent until the run completed, largest MEAN error against "
          "the RF offset in degrees, smallest COHERENCE)")
    for name in names:
        results = [row for row in rows if row["point"] == name and row["kind"] == "calres"]
        if not results:
            errors.append(f"{name}: no calibration result")
            continue
        if runs and len(results) != runs:
            errors.append(f"{name}: {len(results)} calibration results, expected {runs}")
        for row in results:
            if not row["flags"] >> 31 & 1:
                errors.append(f"{name} seed {row['seed']}: calibration run not done "
                              f"(AOA_CAL_RES {row['flags']:08x})")
            if row["cal"] != row["pdoa"]:
                errors.append(f"{name} seed {row['seed']}: AOA_CAL {row['cal']} after LOAD, "
                              f"MEAN {row['pdoa']}")
        print(calibration_summary(name, results))
    unknown = {row["point"] for row in rows} - set(names)
    errors += [f"frames of an unknown point {name}" for name in sorted(unknown)]
    for error in errors:
        print(f"ERROR {error}")
    return 1 if errors else 0


# ------------------------------------------------------------------------------
# Command line
# ------------------------------------------------------------------------------
def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    commands = parser.add_subparsers(dest="command", required=True)
    runs = commands.add_parser("runs", help="write the run list")
    runs.add_argument("--runs", type=int, required=True, help="seeds per point")
    runs.add_argument("--frames", type=int, required=True, help="frames per run")
    runs.add_argument("--first-seed", type=int, default=7001)
    runs.add_argument("--log2n", type=int, default=3, help="calibration frames, as LOG2N")
    runs.add_argument("--cal-snr", type=float, default=20.0,
                      help="SNR per sample of the calibration frames (dB)")
    runs.add_argument("--out", type=Path, required=True)
    scores = commands.add_parser("score", help="score the runs of a build folder")
    scores.add_argument("build", type=Path)
    scores.add_argument("--frames", type=int, default=0, help="frames expected per point")
    scores.add_argument("--runs", type=int, default=0, help="runs expected per point")
    args = parser.parse_args(argv)

    if args.command == "runs":
        args.out.parent.mkdir(parents=True, exist_ok=True)
        args.out.write_text(yaml.safe_dump(run_list(args.runs, args.frames, args.first_seed,
                                                    args.log2n, args.cal_snr),
                                           sort_keys=False))
        return 0
    return score(args.build, args.frames, args.runs)


if __name__ == "__main__":
    sys.exit(main())
