#!/usr/bin/env python3
# ==============================================================================
# aoa_model_vectors.py : AoA unit vectors from the reference model
# ==============================================================================
"""Write vectors of the AoA unit from the reference model (dv/model).

lags  lags.txt, one frame per line, every field decimal:
        a0_re a0_im a1_re a1_im cal_phase spacing aoa_frame n_seg sts_fail path
        other_ok invalid pdoa angle clip mag0 mag1 raw k s15 c15
      The first eleven are the inputs (lag values of port 0 and port 1,
      AOA_CAL.PHASE signed, AOA_CFG.SPACING unsigned, the frame's kind and
      the STS result's flags), the next six the outputs of mub_aoa_res_s
      (zero when invalid or not an AoA frame) and the last four the steps
      of the arithmetic, formed from the lag values whatever the validity.
cal   cal.txt, calibration runs, each as a line
        run index log2n load
      (log2n as written, 0 to 15), then one line per frame
        frame <the 21 fields of lags.txt>
      of which 2^min(log2n, 8) are valid AoA results, the others invalid
      ones that the run must not count, and last
        result mean coherence x sum_re sum_im count
      with x the final x of the mean's CORDIC and count the frames counted.

Lines that start with # are comments. Both files are written whole from
--seed, so the same command gives the same files.
"""

import argparse
import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from mub_model import aoa  # noqa: E402

LAG_LIMIT = 1 << (aoa.LAG_BITS - 1)
STS_LAG_LIMIT = 254 * 8192
COLUMNS = ("a0_re a0_im a1_re a1_im cal_phase spacing aoa_frame n_seg sts_fail path other_ok "
           "invalid pdoa angle clip mag0 mag1 raw k s15 c15")


# ------------------------------------------------------------------------------
# One frame
# ------------------------------------------------------------------------------
def frame_line(port0, port1, cal_phase, spacing, aoa_frame=1, n_seg=4, sts_fail=0, path=1,
               other_ok=1):
    if not path:
        port0 = port1 = (0, 0)
        sts_fail = 1
        other_ok = 0
    result = aoa.frame_result(port0, port1, aoa_frame, n_seg, sts_fail, other_ok, cal_phase,
                              spacing)
    steps = aoa.aoa_result(port0, port1, cal_phase, spacing)
    fields = result.fields()
    values = [*port0, *port1, cal_phase, spacing, aoa_frame, n_seg, sts_fail, path, other_ok,
              fields["invalid"], fields["pdoa"], fields["angle"], fields["clip"], fields["mag0"],
              fields["mag1"], steps.raw, steps.prescale, steps.s15, steps.c15]
    return " ".join(str(int(v)) for v in values), result, steps


def polar(magnitude, phase):
    return (int(round(magnitude * math.cos(phase))), int(round(magnitude * math.sin(phase))))


def clamp_lag(value):
    return tuple(int(min(max(part, -LAG_LIMIT), LAG_LIMIT - 1)) for part in value)


# ------------------------------------------------------------------------------
# Lag cases
# ------------------------------------------------------------------------------
def edge_cases():
    """Hand-chosen frames at the limits of each step."""
    top = LAG_LIMIT - 1
    cases = [
        # largest lag values of the type and of the correlator
        ((top, top), (top, top), 0, 0x8000),
        ((-LAG_LIMIT, -LAG_LIMIT), (top, top), 0, 0x8000),
        ((-LAG_LIMIT, 0), (-LAG_LIMIT, 0), 0, 0x8000),
        ((STS_LAG_LIMIT, -STS_LAG_LIMIT), (-STS_LAG_LIMIT, STS_LAG_LIMIT), 0, 0x8000),
        # product at the prescale boundary: 2^29 - 2^10, 2^29 and -2^29
        ((1 << 10, 0), ((1 << 19) - 1, 0), 0, 0x8000),
        ((1 << 10, 0), (1 << 19, 0), 0, 0x8000),
        ((1 << 10, 0), (0, 1 << 19), 0, 0x8000),
        ((256, 0), (-(1 << 21), 0), 0, 0x8000),
        ((256, 0), (-(1 << 21), 1), 0, 0x8000),
        # smallest lag values
        ((1, 0), (1, 0), 0, 0x8000),
        ((1, 0), (0, 1), 0, 0x8000),
        ((1, 0), (-1, 0), 0, 0x8000),
        ((0, -1), (1, 0), 0, 0x8000),
        # equal phases, so s15 = 0 and c15 = 32768
        ((5000, -3000), (5000, -3000), 0, 0x8000),
        ((-700000, 1), (-700000, 1), 0, 0xFFFF),
        # opposite phases, the half turn
        ((400000, 0), (-400000, 0), 0, 0x4000),
        ((400000, 0), (-400000, -1), 0, 0x4000),
        ((400000, 0), (-400000, 1), 0, 0x4000),
        ((0, 300000), (0, -300000), 0, 0x8000),
        # wrap of the calibrated PDoA
        ((300000, 0), polar(300000, math.pi * 0.999), -700, 0x4000),
        ((300000, 0), polar(300000, -math.pi * 0.999), 700, 0x4000),
        ((300000, 0), polar(300000, 0.5), 32767, 0x8000),
        ((300000, 0), polar(300000, -0.5), -32768, 0x8000),
        # clip on both sides and the sine's limits
        ((300000, 0), polar(300000, 0.8 * math.pi), 0, 0xC000),
        ((300000, 0), polar(300000, -0.8 * math.pi), 0, 0xC000),
        ((300000, 0), polar(300000, math.pi * (1 - 2 ** -12)), 0, 0x8000),
        ((300000, 0), polar(300000, -math.pi), 0, 0x8000),
        ((300000, 0), polar(300000, 1.0), 0, 0xFFFF),
        ((300000, 0), polar(300000, 1.0), 0, 0),
        ((300000, 0), polar(300000, 1.0), 0, 1),
    ]
    lines = [frame_line(*case)[0] for case in cases]

    # s15 from pdoa alone: calibrate the raw PDoA away and step the rest
    port0, port1 = (600000, 0), polar(600000, 1.3)
    raw = aoa.aoa_result(port0, port1).raw
    for pdoa, spacing in ((32767, 0x8000), (-32768, 0x8000), (-32767, 0x8000), (1, 0x4000),
                          (-1, 0x4000), (16384, 0x8000), (-16384, 0x8000), (21845, 0xC000)):
        lines.append(frame_line(port0, port1, aoa.signed(raw - pdoa, 16), spacing)[0])
    return lines


def validity_cases(rng):
    """Every combination of the frame's kind and the STS flags."""
    lines = []
    for aoa_frame in (0, 1):
        for n_seg in (1, 2, 4):
            for sts_fail in (0, 1):
                for path in (0, 1):
                    for other_ok in (0, 1):
                        port0 = polar(rng.uniform(1e4, 2e6), rng.uniform(-np.pi, np.pi))
                        port1 = polar(rng.uniform(1e4, 2e6), rng.uniform(-np.pi, np.pi))
                        lines.append(frame_line(port0, port1, int(rng.integers(-32768, 32768)),
                                                0x8000, aoa_frame, n_seg, sts_fail, path,
                                                other_ok)[0])
    return lines


def random_case(rng):
    kind = rng.integers(0, 4)
    if kind == 0:
        port0 = tuple(int(v) for v in rng.integers(-LAG_LIMIT, LAG_LIMIT, 2))
        port1 = tuple(int(v) for v in rng.integers(-LAG_LIMIT, LAG_LIMIT, 2))
    else:
        # magnitudes from the threshold's range to the correlator's largest
        magnitudes = 2.0 ** rng.uniform(8, 21, 2)
        phase = rng.uniform(-np.pi, np.pi)
        difference = rng.uniform(-np.pi, np.pi)
        port0 = clamp_lag(polar(magnitudes[0], phase))
        port1 = clamp_lag(polar(magnitudes[1], phase + difference))
    cal_phase = int(rng.integers(-32768, 32768)) if rng.random() < 0.7 else 0
    spacing = 0x8000 if rng.random() < 0.5 else int(rng.integers(0, 1 << 16))
    n_seg = int(rng.choice([2, 4]))
    return frame_line(port0, port1, cal_phase, spacing, 1, n_seg)[0]


def lag_lines(count, rng):
    lines = edge_cases() + validity_cases(rng)
    while len(lines) < count:
        lines.append(random_case(rng))
    return lines


# ------------------------------------------------------------------------------
# Calibration runs
# ------------------------------------------------------------------------------
def run_lines(index, log2n, load, phases, rng, invalid_share=0.2):
    """One run over lag values of the given raw phases (radians), invalid frames between."""
    lines = [f"run {index} {log2n} {int(load)}"]
    raws = []
    for phase in phases:
        while rng.random() < invalid_share:
            port0 = polar(rng.uniform(1e4, 1e6), rng.uniform(-np.pi, np.pi))
            port1 = polar(rng.uniform(1e4, 1e6), rng.uniform(-np.pi, np.pi))
            kind = rng.integers(0, 3)
            line = frame_line(port0, port1, 0, 0x8000, 1, 4, sts_fail=int(kind == 0),
                              other_ok=int(kind != 1)) if kind < 2 else \
                frame_line(port0, port1, 0, 0x8000, 1, 1)
            lines.append("frame " + line[0])
        magnitude = rng.uniform(3e4, 1e6)
        base = rng.uniform(-np.pi, np.pi)
        port0 = polar(magnitude, base)
        port1 = polar(magnitude * rng.uniform(0.5, 2.0), base + phase)
        line, result, steps = frame_line(port0, port1, int(rng.integers(-32768, 32768)), 0x8000,
                                         1, int(rng.choice([2, 4])))
        assert not result.invalid
        raws.append(steps.raw)
        lines.append("frame " + line)
    done = aoa.calibrate(raws, log2n)
    lines.append(f"result {done.mean} {done.coherence} {done.magnitude} {done.sum_re} "
                 f"{done.sum_im} {len(raws)}")
    return lines


def cal_lines(rng):
    lines = []
    index = 0

    def add(log2n, load, phases, **options):
        nonlocal index
        lines.extend(run_lines(index, log2n, load, phases, rng, **options))
        index += 1

    # one run of every length about a random offset with a random spread
    for log2n in range(9):
        size = 1 << log2n
        offset = rng.uniform(-np.pi, np.pi)
        add(log2n, log2n % 2, offset + rng.normal(0, rng.uniform(0.02, 1.0), size))
    # LOG2N written as 12 runs 256 frames
    add(12, 1, 2.5 + rng.normal(0, 0.1, 256), invalid_share=0.05)
    # equal phases read 255, spread phases near 0, and the half turn
    add(4, 1, np.full(16, -1.1))
    add(5, 0, np.linspace(-np.pi, np.pi, 32, endpoint=False))
    add(3, 1, np.full(8, np.pi))
    add(1, 0, np.array([0.0, np.pi]))
    add(2, 1, np.array([3.1, -3.1, 3.0, -3.0]))
    return lines


# ------------------------------------------------------------------------------
# Command line
# ------------------------------------------------------------------------------
def header(command):
    return [f"# written by dv/scripts/aoa_model_vectors.py {command}",
            "# from the reference model dv/model/mub_model/aoa.py; do not edit"]


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("kind", choices=("lags", "cal"))
    parser.add_argument("--out", type=Path, required=True, help="output folder")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=1500, help="lags: frames")
    args = parser.parse_args(argv)

    rng = np.random.default_rng(args.seed)
    args.out.mkdir(parents=True, exist_ok=True)
    if args.kind == "lags":
        lines = header(f"lags --seed {args.seed} --count {args.count}")
        lines.append("# " + COLUMNS)
        lines += lag_lines(args.count, rng)
        (args.out / "lags.txt").write_text("\n".join(lines) + "\n")
    else:
        lines = header(f"cal --seed {args.seed}")
        lines.append("# run index log2n load / frame " + COLUMNS
                     + " / result mean coherence x sum_re sum_im count")
        lines += cal_lines(rng)
        (args.out / "cal.txt").write_text("\n".join(lines) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
