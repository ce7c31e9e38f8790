#!/usr/bin/env python3
# ==============================================================================
# sts_targets.py : run list and score of the STS check measurement
# ==============================================================================
"""Write the run list of the STS check measurement, or score its results.

runs   writes a run_tests.py list with one entry per measurement point, each
       with RUNS seeds of FRAMES frames of tb_sts_targets. The list goes to
       the build folder, not to dv/tests, so that CI does not run it.
score  reads the sts.csv of every run below a build folder and prints, per
       point, the frames, the STS_FAIL rate, the mean, RMS and 95th
       percentile of STS_DIFF over the frames with an STS path, and the
       frames whose STS time lies more than one sample ahead of (early) or
       behind (late) the true first path. It fails when a line cannot be
       read, a run wrote no file, or a point has another number of frames
       than expected.
"""

import argparse
import math
import sys
from pathlib import Path

import yaml

GENERATOR = "python3 dv/scripts/sts_model_vectors.py"
KEY = "3c1d5e7f9a0b2c4d6e8f10213243f5a6"
COUNTER = "4d55420100000c1a0000000000020000"
SAMPLE_UNITS = 64
ATTACK_LEAD = 4

# name, channel profile, SNR per sample (dB), STS_SEG code, attack
POINTS = [
    ("single_m15_n1", "single", -15.0, 0, False),
    ("single_m15_n4", "single", -15.0, 2, False),
    ("first_path_m15_n1", "first_path", -15.0, 0, False),
    ("first_path_m15_n4", "first_path", -15.0, 2, False),
    ("single_p20_n1", "single", 20.0, 0, False),
    ("attack_m15_n1", "single", -15.0, 0, True),
    ("attack_p20_n1", "single", 20.0, 0, True),
]
COLUMNS = ["point", "seed", "frame", "flags", "fail", "diff", "quality", "ts_error", "sts_error"]


# ------------------------------------------------------------------------------
# Run list
# ------------------------------------------------------------------------------
def run_list(runs, frames, first_seed):
    entries = []
    for index, (name, profile, snr_db, code, attack) in enumerate(POINTS):
        kind = "attack" if attack else "tx"
        vector = (f"{GENERATOR} {kind} --key {KEY} --v {COUNTER} --seg {code} --nrep 16 "
                  f"--advance {ATTACK_LEAD} --out {{build}}/vec" if attack else
                  f"{GENERATOR} {kind} --key {KEY} --v {COUNTER} --seg {code} --nrep 16 "
                  f"--out {{build}}/vec")
        plusargs = ["+test=sts", "+vec_dir={build}", "+vec=vec", f"+frames={frames}",
                    f"+profile={profile}", f"+snr_db={snr_db}", f"+point={name}",
                    "+csv={build}/sts.csv"]
        if attack:
            plusargs.append("+attack")
        seeds = list(range(first_seed + 100 * index, first_seed + 100 * index + runs))
        entries.append({"name": f"target_sts_{name}", "filelist": "dv/tb/tb_sts_targets.f",
                        "top": "tb_sts_targets", "seeds": seeds, "pre": [vector],
                        "plusargs": plusargs})
    return entries


# ------------------------------------------------------------------------------
# Score
# ------------------------------------------------------------------------------
def read_rows(build):
    rows = []
    errors = []
    for entry in sorted(Path(build).glob("target_sts_*_s*")):
        path = entry / "sts.csv"
        if not path.exists():
            errors.append(f"{entry.name}: no sts.csv")
            continue
        for number, line in enumerate(path.read_text().splitlines(), 1):
            fields = line.strip().split(",")
            if len(fields) != len(COLUMNS):
                errors.append(f"{path}:{number}: unparsed line '{line.strip()}'")
                continue
            try:
                row = dict(zip(COLUMNS, fields))
                for key in COLUMNS[1:]:
                    row[key] = int(row[key], 16) if key == "flags" else int(row[key])
            except ValueError:
                errors.append(f"{path}:{number}: unparsed line '{line.strip()}'")
                continue
            rows.append(row)
    return rows, errors


def percentile95(values):
    ordered = sorted(abs(v) for v in values)
    return ordered[math.ceil(0.95 * len(ordered)) - 1]


def summary(name, rows):
    count = len(rows)
    fails = sum(row["fail"] for row in rows)
    found = [row for row in rows if row["quality"] > 0 or row["diff"] != 0]
    diffs = [row["diff"] for row in found]
    early = sum(row["sts_error"] < -SAMPLE_UNITS for row in found)
    late = sum(row["sts_error"] > SAMPLE_UNITS for row in found)
    line = f"{name:20s} {count:6d} {fails:5d} {fails / count:7.3f} {len(found):6d}"
    if diffs:
        mean = sum(diffs) / len(diffs)
        rms = math.sqrt(sum(d * d for d in diffs) / len(diffs))
        line += f" {mean:7.1f} {rms:7.1f} {percentile95(diffs):5d}"
    else:
        line += f" {'-':>7s} {'-':>7s} {'-':>5s}"
    return line + f" {early:5d} {late:5d}"


def score(build, frames):
    rows, errors = read_rows(build)
    names = [point[0] for point in POINTS]
    print(f"{'point':20s} {'frames':>6s} {'fails':>5s} {'rate':>7s} {'path':>6s} "
          f"{'mean':>7s} {'rms':>7s} {'p95':>5s} {'early':>5s} {'late':>5s}")
    print("(STS_DIFF statistics in 1/64 sample over frames with an STS path; early and late: "
          "STS time more than one sample from the true first path)")
    for name in names:
        point_rows = [row for row in rows if row["point"] == name]
        if not point_rows:
            errors.append(f"{name}: no frames")
            continue
        if frames and len(point_rows) != frames:
            errors.append(f"{name}: {len(point_rows)} frames, expected {frames}")
        print(summary(name, point_rows))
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
    runs.add_argument("--first-seed", type=int, default=3001)
    runs.add_argument("--out", type=Path, required=True)
    scores = commands.add_parser("score", help="score the runs of a build folder")
    scores.add_argument("build", type=Path)
    scores.add_argument("--frames", type=int, default=0, help="frames expected per point")
    args = parser.parse_args(argv)

    if args.command == "runs":
        args.out.parent.mkdir(parents=True, exist_ok=True)
        args.out.write_text(yaml.safe_dump(run_list(args.runs, args.frames, args.first_seed),
                                           sort_keys=False))
        return 0
    return score(args.build, args.frames)


if __name__ == "__main__":
    sys.exit(main())
