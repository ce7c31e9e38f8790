#!/usr/bin/env python3
# ==============================================================================
# target_runs.py : run lists of the target measurements
# ==============================================================================
"""Write the test list of one target measurement for run_tests.py.

A timestamp measurement is RUNS runs of tb_targets with distinct seeds, each
sending FRAMES frames and writing its own CSV, with one entry per pair of
fixed clock offsets when these are given. A BER measurement is one entry
per mapping and Eb/N0 point, each with RUNS seeds of FRAMES frames. The list
is written to the build folder and is not kept in dv/tests, so that CI does
not run the full measurements.
"""

import argparse
import sys
from pathlib import Path

import yaml

GENERATOR = "python3 dv/scripts/gen_tx_vectors.py"
MAPPING_RATES = {"qpsk": 3, "16qam": 4, "64qam": 5}


def parse_offsets(text):
    """-20:+20,0:0 as [(ppm_a, ppm_b)]."""
    pairs = []
    for part in text.split(","):
        ppm_a, ppm_b = part.split(":")
        pairs.append((float(ppm_a), float(ppm_b)))
    return pairs


def offset_tag(ppm_a, ppm_b):
    """Entry suffix of an offset pair, a-20 and b+20 as am20_bp20."""
    def signed(value):
        text = f"{value:g}"
        return text.replace("-", "m") if value < 0 else ("p" + text if value > 0 else text)
    return f"a{signed(ppm_a)}_b{signed(ppm_b)}"


def timestamp_list(args):
    seeds = list(range(args.first_seed, args.first_seed + args.runs))
    vector = (f"{GENERATOR} --rate 2 --mhr 0 --len 4 --nrep 16 --lane 0 "
              f"--seed {args.first_seed} --out {{build}}/vec")
    entry = {
        "name": args.name,
        "filelist": "dv/tb/tb_targets.f",
        "top": "tb_targets",
        "seeds": seeds,
        "pre": [vector],
        "plusargs": [
            "+test=timestamp",
            "+vec_dir={build}",
            "+vec=vec",
            f"+frames={args.frames}",
            f"+profile={args.profile}",
            f"+snr_db={args.snr_db}",
            "+csv={build}/ts.csv",
            "+centre_csv={build}/ts_centre.csv",
        ],
        "timeout": args.timeout,
    }
    if not args.offsets:
        return [entry]

    # One entry per offset pair, all on the same seeds
    entries = []
    for ppm_a, ppm_b in parse_offsets(args.offsets):
        fixed = dict(entry, name=f"{args.name}_{offset_tag(ppm_a, ppm_b)}")
        fixed["plusargs"] = entry["plusargs"] + [f"+ppm_a={ppm_a:g}", f"+ppm_b={ppm_b:g}"]
        entries.append(fixed)
    return entries


def parse_points(text):
    """qpsk:11,11.5;16qam:15,15.5 as {mapping: [points]}, none for no noise."""
    points = {}
    for part in text.split(";"):
        name, values = part.split(":")
        if name not in MAPPING_RATES:
            raise ValueError(f"unknown mapping {name}")
        points[name] = [None if value == "none" else float(value) for value in values.split(",")]
    return points


def ber_entry(args, name, rate, ebn0, ppm_a, ppm_b, seeds, vector_seeds):
    """One BER entry; several vector seeds give the sets vec_0, vec_1 and so on."""
    if len(vector_seeds) == 1:
        pre = [f"{GENERATOR} --rate {rate} --mhr 0 --len {args.length} --nrep 16 "
               f"--lane 0 --seed {vector_seeds[0]} --out {{build}}/vec"]
    else:
        pre = [f"{GENERATOR} --rate {rate} --mhr 0 --len {args.length} --nrep 16 "
               f"--lane 0 --seed {seed} --out {{build}}/vec_{k}"
               for k, seed in enumerate(vector_seeds)]
    entry = {
        "name": name,
        "filelist": "dv/tb/tb_targets.f",
        "top": "tb_targets",
        "seeds": seeds,
        "pre": pre,
        "plusargs": [
            "+test=ber",
            "+vec_dir={build}",
            "+vec=vec",
            f"+vectors={len(vector_seeds)}",
            f"+frames={args.frames}",
            f"+profile={args.channel}",
            "+noiseless" if ebn0 is None else f"+ebn0_db={ebn0}",
            f"+ppm_a={ppm_a:g}",
            f"+ppm_b={ppm_b:g}",
            "+ber_csv={build}/ber.csv",
        ],
        "timeout": args.timeout,
    }
    if args.fe_record:
        entry["filelist"] = "dv/tb/tb_targets_fe.f"
        entry["plusargs"].append("+fe_record={build}/fe.rec")
    return entry


def ber_list(args):
    """Entries of every offset pair, mapping and point.

    With one vector set the runs of a point share its payload. With more,
    every run gets its own entry and payloads, so that no payload repeats.
    """
    entries = []
    offsets = parse_offsets(args.offsets) if args.offsets else [(0.0, 0.0)]
    for offset_index, (ppm_a, ppm_b) in enumerate(offsets):
        base = args.first_seed + 500 * offset_index
        prefix = f"{args.name}_{offset_tag(ppm_a, ppm_b)}" if args.offsets else args.name
        for name, values in parse_points(args.points).items():
            rate = MAPPING_RATES[name]
            for index, ebn0 in enumerate(values):
                point = "none" if ebn0 is None else f"{ebn0:.2f}".replace(".", "p")
                entry_name = f"{prefix}_{name}_{point}"
                seeds = [base + 1000 * rate + 10 * index + run for run in range(args.runs)]
                if args.vectors == 1:
                    entries.append(ber_entry(args, entry_name, rate, ebn0, ppm_a, ppm_b, seeds,
                                             [base + 100 * rate + index]))
                    continue
                for seed in seeds:
                    if args.seeds and seed not in args.seeds:
                        continue
                    vector_seeds = [64 * seed + k for k in range(args.vectors)]
                    entries.append(ber_entry(args, f"{entry_name}_r{seed}", rate, ebn0, ppm_a,
                                             ppm_b, [seed], vector_seeds))
    return entries


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("kind", choices=("timestamp", "ber"))
    parser.add_argument("--name", required=True, help="test name of the entries")
    parser.add_argument("--out", type=Path, required=True, help="YAML file to write")
    parser.add_argument("--runs", type=int, required=True, help="seeds per entry")
    parser.add_argument("--frames", type=int, required=True, help="frames per run")
    parser.add_argument("--first-seed", type=int, default=1001)
    parser.add_argument("--profile", default="single", help="channel profile (timestamp)")
    parser.add_argument("--snr-db", type=float, default=-15.0,
                        help="per-sample SNR in dB (timestamp)")
    parser.add_argument("--offsets", default="",
                        help="fixed clock offsets of A and B in ppm (timestamp), "
                             "as -20:+20,0:0")
    parser.add_argument("--points", default="",
                        help="Eb/N0 points (BER), as qpsk:11,11.5;16qam:15,15.5")
    parser.add_argument("--len", type=int, default=500, dest="length",
                        help="payload octets per frame (BER)")
    parser.add_argument("--channel", default="three_tap", help="channel profile (BER)")
    parser.add_argument("--vectors", type=int, default=1,
                        help="payloads per run (BER), each run its own entry when over 1")
    parser.add_argument("--timeout", type=int, default=3600, help="wall-clock limit per run")
    parser.add_argument("--seeds", type=lambda text: {int(s) for s in text.split(",")},
                        default=None, help="keep only these run seeds (BER, over one vector set)")
    parser.add_argument("--fe-record", action="store_true",
                        help="also record B's front-end output in fe.rec (BER)")
    args = parser.parse_args(argv)

    if args.kind == "timestamp":
        entries = timestamp_list(args)
    else:
        if not args.points:
            parser.error("a BER list needs --points")
        entries = ber_list(args)
    args.out.parent.mkdir(parents=True, exist_ok=True)
    args.out.write_text(yaml.safe_dump(entries, sort_keys=False))
    print(f"{args.out}: {len(entries)} entries, "
          f"{sum(len(entry['seeds']) for entry in entries)} runs of {args.frames} frames")
    return 0


if __name__ == "__main__":
    sys.exit(main())
