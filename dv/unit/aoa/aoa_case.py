#!/usr/bin/env python3
# ==============================================================================
# aoa_case.py : frame cases of the angle-of-arrival unit from the model
# ==============================================================================
"""Write frames.txt for tb_mub_aoa: one STS result per line with the
expected AoA fields and calibration outcome from the reference model.

Each line is "F" followed by these integers:

  sts_mode aoa_mode sts_seg ant_sel
  a0_re a0_im a1_re a1_im other_ok fail diff quality ctr phase spacing
  start_at start_k start_log2n start_load
  clear_at clear_k clear_kind
  result frame invalid clip pdoa angle mag0 mag1 phasor_x phasor_y
  done mean coherence load busy

start_at places a calibration start against this frame's result: 0 none,
1 k clocks after i_sts_res.valid and before the output, 2 in the output
clock, 3 between the output and the done the frame may complete, 4 in the
clock of that done. clear_at places a clear (kind 0 rx abort, 1 tl.abort,
2 tl.frame_start): 0 none, 1 k clocks after i_sts_res.valid up to the output
clock, 2 after the output. The bench maps k onto the clocks of its stated
latencies, so this script needs none of them.
"""

import argparse
import cmath
import math
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from mub_model import aoa  # noqa: E402

LAG_MIN = -(1 << 21)
LAG_MAX = (1 << 21) - 1
SEG_CODES = {0: 1, 1: 2, 2: 4}


def lag_random(rng, bits=None):
    """A lag value whose rails have a random bit length."""
    bits = bits or rng.randint(1, 22)
    low = -(1 << (bits - 1))
    return rng.randint(low, -low - 1), rng.randint(low, -low - 1)


def lag_turned(rng, base, turn, gain=1.0, noise=0.0):
    """base turned by turn cycles, scaled and with noise, clipped to 22 bits."""
    value = complex(*base) * gain * cmath.exp(2j * math.pi * turn)
    value += complex(rng.gauss(0, noise), rng.gauss(0, noise))
    return (max(LAG_MIN, min(LAG_MAX, round(value.real))),
            max(LAG_MIN, min(LAG_MAX, round(value.imag))))


class Frame:
    def __init__(self, a0, a1, phase=0, spacing=aoa.SPACING_HALF_WAVE, sts_mode=1,
                 aoa_mode=1, seg=2, ant_sel=0, other_ok=1, fail=0, diff=0, quality=0, ctr=0):
        self.a0 = a0
        self.a1 = a1
        self.phase = phase
        self.spacing = spacing
        self.sts_mode = sts_mode
        self.aoa_mode = aoa_mode
        self.seg = seg
        self.ant_sel = ant_sel
        self.other_ok = other_ok
        self.fail = fail
        self.diff = diff
        self.quality = quality
        self.ctr = ctr
        self.start = (0, 0, 0, 0)
        self.clear = (0, 0, 0)

    def aoa_frame(self):
        return bool(self.sts_mode and self.aoa_mode)

    def valid(self):
        return self.aoa_frame() and self.seg != 0 and not self.fail and self.other_ok


def random_frame(rng, frame_mix=True):
    frame = Frame(lag_random(rng), lag_random(rng),
                  phase=rng.randint(-32768, 32767),
                  spacing=rng.choice([aoa.SPACING_HALF_WAVE, rng.randint(0, 0xFFFF),
                                      rng.randint(0x6000, 0xA000)]),
                  seg=rng.choice([1, 2]), ant_sel=rng.randint(0, 1),
                  diff=rng.randint(-2048, 2047), quality=rng.randint(0, 255),
                  ctr=rng.getrandbits(32))
    if frame_mix:
        pick = rng.random()
        if pick < 0.05:
            frame.seg = 0
        elif pick < 0.10:
            frame.fail = 1
        elif pick < 0.15:
            frame.other_ok = 0
        elif pick < 0.18:
            frame.aoa_mode = 0
        elif pick < 0.20:
            frame.sts_mode = 0
    return frame


def pdoa_frame(rng, target, spacing):
    """A valid frame whose PDoA is exactly target, set through PHASE."""
    a0 = lag_random(rng, rng.randint(8, 22))
    a1 = lag_random(rng, rng.randint(8, 22))
    raw = aoa.raw_pdoa(a0, a1)
    return Frame(a0, a1, phase=aoa.signed(raw - target, 16), spacing=spacing,
                 seg=rng.choice([1, 2]), ant_sel=rng.randint(0, 1))


def edge_frames(rng):
    frames = []
    full = (LAG_MAX, LAG_MIN)
    zero = (0, 0)

    # Zero vectors
    frames += [Frame(zero, zero), Frame(zero, (LAG_MAX, LAG_MAX)), Frame((LAG_MIN, 5), zero)]

    # Full scale on every rail
    for a0 in [(x, y) for x in full for y in full]:
        for a1 in [(x, y) for x in full for y in full]:
            frames.append(Frame(a0, a1, phase=rng.randint(-32768, 32767)))

    # Every octant, at small and full scale
    for scale in (3, 1000, LAG_MAX):
        for octant in range(8):
            for delta in (-0.01, 0.0, 0.01):
                frames.append(Frame((scale, 0), lag_turned(rng, (scale, 0), octant / 8 + delta)))

    # The half-turn boundary: z on the negative real axis and one unit off it
    for scale in (1000, LAG_MAX):
        for im in (-1, 0, 1):
            frames.append(Frame((scale, 0), (-scale, im)))
            frames.append(Frame((-scale, im), (scale, 0)))
    frames.append(Frame((LAG_MIN, 0), (LAG_MAX, 0)))
    frames.append(Frame((LAG_MIN, 0), (LAG_MIN, 0)))
    frames.append(Frame((0, LAG_MIN), (LAG_MIN, 0)))

    # Prescale edges: |z| of 2^29 - 2^14, 2^29 and 2^30
    for a1_re in ((1 << 15) - 1, 1 << 15, -(1 << 15), (1 << 16), -(1 << 16) + 1):
        frames.append(Frame((1 << 14, 0), (a1_re, 0)))
        frames.append(Frame((0, 1 << 14), (a1_re, 7)))

    # Sine limits and rounding
    for spacing in (0, 1, 0x7FFF, 0x8000, 0x8001, 0xFFFF):
        for target in (-32768, -32767, -16385, -16384, -16383, -1, 0, 1, 16383, 16384,
                       16385, 32767):
            frames.append(pdoa_frame(rng, target, spacing))
    for target in range(16380, 16388):
        frames.append(pdoa_frame(rng, target, 0xFFFF))
        frames.append(pdoa_frame(rng, -target, 0xFFFF))

    # Invalid and other frames, each with large values so nothing leaks
    for seg, fail, ok in ((0, 0, 1), (1, 1, 1), (2, 0, 0), (2, 1, 0)):
        frames.append(Frame(full, (LAG_MIN, LAG_MAX), seg=seg, fail=fail, other_ok=ok,
                            phase=1234, spacing=0xFFFF))
    for sts_mode, aoa_mode in ((1, 0), (0, 1), (0, 0)):
        frames.append(Frame(full, full, sts_mode=sts_mode, aoa_mode=aoa_mode, fail=1))
        frames.append(Frame(full, full, sts_mode=sts_mode, aoa_mode=aoa_mode))

    for frame in frames:
        frame.diff = rng.randint(-2048, 2047)
        frame.quality = rng.randint(0, 255)
        frame.ctr = rng.getrandbits(32)
        frame.ant_sel = rng.randint(0, 1)
    return frames


def clear_frames(rng, count):
    """Frames with a clear inside the computation, each repeated without it."""
    frames = []
    for index in range(count):
        first = random_frame(rng, frame_mix=False)
        first.clear = (1, index, index % 3)
        again = Frame(first.a0, first.a1, first.phase, first.spacing, seg=first.seg,
                      ant_sel=first.ant_sel, diff=first.diff, quality=first.quality,
                      ctr=first.ctr)
        frames += [first, again]
    return frames


# ------------------------------------------------------------------------------
# Calibration runs
# ------------------------------------------------------------------------------
def run_frames(rng, count, spread, turn=None):
    """count valid frames whose raw PDoA scatter by spread cycles around a turn."""
    turn = rng.random() if turn is None else turn
    frames = []
    for _ in range(count):
        base = lag_random(rng, rng.randint(12, 21))
        if base == (0, 0):
            base = (1000, 0)
        a1 = lag_turned(rng, base, turn + rng.uniform(-spread, spread), rng.uniform(0.5, 1.0))
        frame = Frame(base, a1, phase=rng.randint(-32768, 32767), seg=rng.choice([1, 2]),
                      ant_sel=rng.randint(0, 1))
        frames.append(frame)
    return frames


def start_on(frame, at, log2n, load, k=0):
    frame.start = (at, k, log2n, load)
    return frame


def cal_log2n_frames(rng):
    """One run for every LOG2N, LOAD set and clear, started between frames."""
    frames = []
    for log2n in list(range(9)) + [9, 15]:
        n = 1 << min(log2n, 8)
        spread = rng.choice([0.0, 0.02, 0.2, 0.5])
        run = run_frames(rng, n, spread)
        # Frames that do not count: invalid and other frames between counted ones
        extra = []
        for kind in range(rng.randint(1, 3)):
            other = random_frame(rng, frame_mix=False)
            if kind == 0:
                other.other_ok = 0
            elif kind == 1:
                other.aoa_mode = 0
            else:
                other.seg = 0
            extra.append(other)
        first = Frame((1000, 0), (0, 1000), aoa_mode=0)
        start_on(first, 1, log2n, log2n % 2)
        body = run[:]
        for other in extra:
            body.insert(rng.randint(0, len(body) - 1), other)
        frames += [first] + body
    return frames


def cal_meet_frames(rng):
    """Starts against results, completions and dones, and clears in a run."""
    frames = []

    # A start in the computation of a frame: that frame counts in the new run
    run = run_frames(rng, 4, 0.05)
    start_on(run[0], 1, 2, 1, k=rng.randint(0, 1000))
    frames += run

    # A start in a result's output clock: that result counts in neither run
    run = run_frames(rng, 6, 0.05)
    start_on(run[0], 1, 3, 0, k=5)
    start_on(run[3], 2, 2, 1)
    frames += run + run_frames(rng, 3, 0.05)

    # A start during a run restarts it
    run = run_frames(rng, 5, 0.3)
    start_on(run[0], 1, 3, 1, k=9)
    start_on(run[2], 1, 1, 0, k=40)
    frames += run

    # A start between the completing result and its done drops the done
    for k in range(0, 40, 3):
        run = run_frames(rng, 2, 0.1)
        start_on(run[0], 1, 1, 1, k=k)
        start_on(run[1], 3, 0, 1, k=k)
        frames += run + run_frames(rng, 1, 0.1)

    # A start in the done clock drops the done and keeps the new run busy
    run = run_frames(rng, 2, 0.1)
    start_on(run[0], 1, 1, 1)
    start_on(run[1], 4, 0, 0)
    frames += run + run_frames(rng, 1, 0.1)

    # Clears in the computation drop the result, clears after it change nothing
    run = run_frames(rng, 8, 0.05)
    start_on(run[0], 1, 3, 1, k=2)
    for index, frame in enumerate(run[1:6]):
        frame.clear = (1, rng.randint(0, 1000), index % 3)
    run[7].clear = (2, rng.randint(1, 30), rng.randint(0, 2))
    frames += run + run_frames(rng, 5, 0.05)

    # A run of equal phases reads 255 through the limit, a spread run near 0
    run = run_frames(rng, 16, 0.0)
    start_on(run[0], 1, 4, 0)
    frames += run
    run = [pdoa_frame(rng, 0, aoa.SPACING_HALF_WAVE) for _ in range(4)]
    for frame, turn in zip(run, (0, 16384, -32768, -16384)):
        frame.a1 = lag_turned(rng, frame.a0, turn / 65536.0)
    start_on(run[0], 1, 2, 1)
    frames += run

    # A run started again before any result
    run = run_frames(rng, 2, 0.0)
    start_on(run[0], 1, 5, 1, k=3)
    start_on(run[1], 1, 1, 1, k=4)
    frames += run + run_frames(rng, 1, 0.0)
    return frames


# ------------------------------------------------------------------------------
# The model's own vector files
# ------------------------------------------------------------------------------
SEG_OF_N = {1: 0, 2: 1, 4: 2}
OUTPUTS = ("invalid", "pdoa", "angle", "clip", "mag0", "mag1")


def model_frame(rng, values):
    """A Frame from the 21 columns of lags.txt, and its listed outputs."""
    (a0_re, a0_im, a1_re, a1_im, phase, spacing, aoa_frame, n_seg, fail, path, other_ok,
     *outputs) = values
    frame = Frame((a0_re, a0_im), (a1_re, a1_im), phase=phase, spacing=spacing,
                  aoa_mode=aoa_frame, seg=SEG_OF_N[n_seg], ant_sel=rng.randint(0, 1),
                  other_ok=other_ok, fail=fail or not path, diff=rng.randint(-2048, 2047),
                  quality=rng.randint(0, 255), ctr=rng.getrandbits(32))
    return frame, dict(zip(OUTPUTS, outputs[:len(OUTPUTS)]))


def model_files(rng, lags, cal):
    """Frames of lags.txt and of the runs of cal.txt, each run started in the
    computation of its first frame, with the outputs and run results the files
    list."""
    frames = []
    listed = []
    for line in Path(lags).read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            frame, outputs = model_frame(rng, [int(v) for v in line.split()])
            frames.append(frame)
            listed.append((outputs, None))
    run_start = None
    for line in Path(cal).read_text().splitlines():
        words = line.split()
        if not words or words[0].startswith("#"):
            continue
        if words[0] == "run":
            run_start = (int(words[2]), int(words[3]))
        elif words[0] == "frame":
            frame, outputs = model_frame(rng, [int(v) for v in words[1:]])
            if run_start is not None:
                start_on(frame, 1, run_start[0], run_start[1])
                run_start = None
            frames.append(frame)
            listed.append((outputs, None))
        elif words[0] == "result":
            outputs, _ = listed[-1]
            listed[-1] = (outputs, (int(words[1]), int(words[2])))
    return frames, listed


def check_listed(lines, listed):
    """The expected values written must be those the files list."""
    for number, (line, (outputs, run)) in enumerate(zip(lines, listed), 1):
        values = [int(v) for v in line.split()[1:]]
        written = dict(zip(OUTPUTS, (values[24], values[26], values[27], values[25],
                                     values[28], values[29])))
        if written != outputs:
            raise SystemExit(f"frame {number}: expected {written}, the file lists {outputs}")
        if run is not None and (values[32], values[33], values[34]) != (1, *run):
            raise SystemExit(f"frame {number}: run result {values[32:35]}, the file lists {run}")


# ------------------------------------------------------------------------------
# Expected values
# ------------------------------------------------------------------------------
def expect(frames):
    """Run the frames through the model's AoA and calibration rules."""
    calibration = aoa.CalibrationRun()
    lines = []
    for frame in frames:
        result = aoa.frame_result(frame.a0, frame.a1, frame.aoa_frame(), SEG_CODES[frame.seg],
                                  frame.fail, frame.other_ok, frame.phase, frame.spacing)
        phasor = aoa.cordic_rotate(result.raw) if frame.valid() else (0, 0)
        start_at, _, log2n, load = frame.start
        given = not (frame.clear[0] == 1)
        counts = given and frame.valid()

        # Start and result in their order of clocks
        completed = None
        if start_at == 1:
            calibration.start(log2n, load)
        if counts and start_at != 2:
            completed = calibration.add(result.raw)
        if start_at in (2, 3, 4):
            calibration.start(log2n, load)
            completed = None

        done = completed is not None
        fields = result.fields()
        lines.append(" ".join(str(int(v)) for v in [
            frame.sts_mode, frame.aoa_mode, frame.seg, frame.ant_sel,
            *frame.a0, *frame.a1, frame.other_ok, frame.fail, frame.diff, frame.quality,
            frame.ctr, frame.phase, frame.spacing,
            *frame.start, *frame.clear,
            int(given), int(frame.aoa_frame()), fields["invalid"], fields["clip"],
            fields["pdoa"], fields["angle"], fields["mag0"], fields["mag1"], *phasor,
            int(done), completed.mean if done else 0, completed.coherence if done else 0,
            int(done and calibration.load), int(calibration.busy)]))
    return ["F " + line for line in lines]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("kind", choices=["random", "edges", "clear", "cal_log2n", "cal_meet",
                                         "model"])
    parser.add_argument("--lags", default="dv/tests/cases/aoa/lags.txt")
    parser.add_argument("--cal", default="dv/tests/cases/aoa/cal.txt")
    parser.add_argument("--count", type=int, default=500)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    if args.kind == "random":
        frames = [random_frame(rng) for _ in range(args.count)]
    elif args.kind == "edges":
        frames = edge_frames(rng)
    elif args.kind == "clear":
        frames = clear_frames(rng, args.count)
    elif args.kind == "cal_log2n":
        frames = cal_log2n_frames(rng)
    elif args.kind == "cal_meet":
        frames = cal_meet_frames(rng)
    else:
        frames, listed = model_files(rng, args.lags, args.cal)

    lines = expect(frames)
    if args.kind == "model":
        check_listed(lines, listed)
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    (out / "frames.txt").write_text("\n".join(lines) + "\n")
    print(f"{len(frames)} frames in {out / 'frames.txt'}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
