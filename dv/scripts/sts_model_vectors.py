#!/usr/bin/env python3
# ==============================================================================
# sts_model_vectors.py : STS test vectors from the reference model
# ==============================================================================
"""Write STS test vectors from the reference model (dv/model).

tx     packet.txt (empty, an STS frame takes no packet), dac.txt and frame.txt
       in the format of gen_tx_vectors.py. frame.txt holds rate=0, mhr_len=0,
       payload_len=0, n_rep, lane, samples, sfd_offset, hcs=0, crc32=0,
       sts_seg, n_seg, then key0..key3, v0..v3 and next_v0..next_v3 as
       0x-prefixed register words (byte 4 i of the key or V in bits 31:24 of
       word i).
aes    aes.hex, one line per block: key, plaintext, ciphertext.
chips  frame.hex (key, V and the STS_SEG code, one per line), blocks.hex (one
       line per counter block: V_j and AES_K(V_j)) and chips.bin (one chip
       bit per line, 1 for a -1 chip, chip 0 first), for one or more frames
       back to back, each with V advanced by 16 N_seg.
attack a frame to play into a receiver: the STS frame delayed by --advance
       samples, plus an early copy of its preamble and SFD alone (no STS)
       at sample 0, with the copy scaled by --copy-level (rounded to whole
       DAC units). The files are those of tx, with samples and sfd_offset
       of the early copy (the preamble's first path) and advance added.
       --field pairs or gap replaces the STS segments by a signal that does
       not follow the chips (field= is then added): pairs puts +b and -b on
       the two samples of every chip, b = +-10 at random, and gap puts +-10
       on the 56 samples before every segment's chips and nothing on them.
rx     a received STS frame as derotated samples and the floating-point
       receiver's view of it. samples.txt holds one sample per line as
       "re im", 8-bit rails (four units per ADC step), the first line being
       sample index first_idx. frame.txt holds first_idx, sfd_idx, n_rep,
       sts_seg, n_seg, sts_thresh, sts_floor, delay (path delay in samples,
       times 1,000), key0..key3 and v0..v3. corr.txt holds one line per lag
       from -56 to 7: lag, re and im of A[t], and P[t]. result.txt holds
       found, energy (E), first_lag, peak_lag, delta (the fraction in 1/64
       sample), quality and ts_sts (with no drift and no antenna delay),
       by the fixed-point rules of the STS unit description, section 5.

Keys and counter values not given are drawn from the seed. With --after N,
tx and attack write the frame that follows N frames of the same N_seg sent
from --v, so its counter value is V advanced N times.
"""

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

from mub_model import framing, sts  # noqa: E402
from mub_model.channel import add_noise, analog_receive  # noqa: E402
from mub_model.rx_float import (STS_FLOOR_RESET, STS_LAGS, STS_THRESH_RESET,  # noqa: E402
                                TIME_MOD, Finger, sts_correlate, sts_first_path, sts_time)
from mub_model.tx import DAC_LIMIT, transmit_sts  # noqa: E402

from gen_tx_vectors import write_dac  # noqa: E402

LANES = 3
ADC_LIMIT = 31
RAIL_UNITS = 4
RECORD_LEAD = 64


# ------------------------------------------------------------------------------
# Writers
# ------------------------------------------------------------------------------
def register_lines(name, value):
    return [f"{name}{i}=0x{word:08x}" for i, word in enumerate(sts.key_words(value))]


def write_tx(out, key, v, n_rep, code, lane=0):
    """One STS transmit frame; returns the model's StsFrame."""
    n_seg = framing.sts_segments(code)
    if n_seg is None:
        raise ValueError("STS_SEG code 3 sends no frame")
    frame = transmit_sts(key, v, n_rep, n_seg)
    out = Path(out)
    out.mkdir(parents=True, exist_ok=True)
    (out / "packet.txt").write_text("")
    write_dac(out / "dac.txt", frame.iq)

    info = dict(rate=0, mhr_len=0, payload_len=0, n_rep=n_rep, lane=lane,
                samples=frame.num_samples, sfd_offset=frame.sfd_offset, hcs=0, crc32=0,
                sts_seg=code, n_seg=n_seg)
    lines = [f"{key}={value}" for key, value in info.items()]
    lines += register_lines("key", frame.key)
    lines += register_lines("v", frame.v)
    lines += register_lines("next_v", frame.next_v)
    (out / "frame.txt").write_text("\n".join(lines) + "\n")
    return frame


def sts_field(frame, form, rng, level):
    """In-phase rail of the STS segments in place of the chips.

    pairs puts +b and -b on the two samples of every chip (b = +-level at
    random), so every lag-zero pair sum is zero. gap puts +-level on the 56
    samples before every segment's chips and nothing on the chips.
    """
    rail = np.zeros(frame.num_samples - frame.sfd_offset, dtype=np.int64)
    for segment in range(frame.n_seg):
        x = frame.chip_start(segment) - frame.sfd_offset
        values = level * rng.choice([-1, 1], 2048 if form == "pairs" else 56)
        if form == "pairs":
            rail[x:x + 4096:2] = values
            rail[x + 1:x + 4096:2] = -values
        else:
            rail[x - 56:x] = values
    return rail


def write_attack(out, key, v, n_rep, code, advance, copy_level=1.0, form=None, rng=None,
                 level=10):
    """STS frame behind an early copy of its preamble and SFD; returns the StsFrame.

    With form (pairs or gap, see sts_field) the frame's STS segments are
    replaced by a signal that does not follow the chips.
    """
    frame = write_tx(out, key, v, n_rep, code)
    out = Path(out)
    copy = np.rint(copy_level * frame.iq[:frame.sfd_offset]).astype(np.int64)
    iq = np.zeros((advance + frame.num_samples, 2), dtype=np.int64)
    iq[advance:] = frame.iq
    if form is not None:
        iq[advance + frame.sfd_offset:, 0] = sts_field(frame, form, rng, level)
    iq[:frame.sfd_offset] += copy
    if np.max(np.abs(iq)) > DAC_LIMIT:
        raise ValueError("the copy and the frame together pass the DAC range")
    write_dac(out / "dac.txt", iq)

    lines = (out / "frame.txt").read_text().splitlines()
    lines = [f"samples={len(iq)}" if line.startswith("samples=") else line for line in lines]
    lines.append(f"advance={advance}")
    if form is not None:
        lines.append(f"field={form}")
    (out / "frame.txt").write_text("\n".join(lines) + "\n")
    return frame


def write_aes(out, count, rng):
    keys = rng.integers(0, 256, (count, 16), dtype=np.uint8)
    blocks = rng.integers(0, 256, (count, 16), dtype=np.uint8)
    lines = []
    for key, block in zip(keys, blocks):
        cipher = sts.encrypt(key.tobytes(), block.tobytes())
        lines.append(f"{key.tobytes().hex()} {block.tobytes().hex()} {cipher.hex()}")
    out = Path(out)
    out.mkdir(parents=True, exist_ok=True)
    (out / "aes.hex").write_text("\n".join(lines) + "\n")


def write_chips(out, key, v, code, frames=1):
    """Chips of frames back to back; code 3 counts as four segments, as on receive."""
    n_seg = framing.sts_segments(code) or framing.STS_SEGMENTS[2]
    key = sts.as_bytes(key)
    v = sts.counter_value(v)
    block_lines = []
    bits = []
    frame_v = v
    for _ in range(frames):
        counters = sts.counter_blocks(frame_v, sts.BLOCKS_PER_SEGMENT * n_seg)
        ciphers = sts.encrypt_blocks(key, counters)
        block_lines += [f"{c.tobytes().hex()} {e.tobytes().hex()}"
                        for c, e in zip(counters, ciphers)]
        bits.append((1 - sts.chips(key, frame_v, n_seg)) // 2)
        frame_v = sts.advance(frame_v, n_seg)

    out = Path(out)
    out.mkdir(parents=True, exist_ok=True)
    (out / "frame.hex").write_text(f"{key.hex()}\n{v:032x}\n{code:x}\n")
    (out / "blocks.hex").write_text("\n".join(block_lines) + "\n")
    (out / "chips.bin").write_text("\n".join(str(int(b)) for b in np.concatenate(bits)) + "\n")


def derotated_record(frame, delay, snr_db, adc_gain, rng):
    """Integer 8-bit rails of the frame through one path, noise and the ADC.

    The record starts RECORD_LEAD samples ahead of the frame, whose sample 0
    is at index RECORD_LEAD + delay.
    """
    samples = np.concatenate([np.zeros(RECORD_LEAD), frame.samples])
    received = analog_receive(samples, [Finger(delay, np.exp(1j * rng.uniform(0, 2 * np.pi)))])
    if snr_db is not None:
        received = add_noise(received, 100.0 / 10.0 ** (snr_db / 10.0), rng)
    adc = [np.clip(np.rint(adc_gain * part), -ADC_LIMIT - 1, ADC_LIMIT)
           for part in (received.real, received.imag)]
    return (RAIL_UNITS * adc[0]).astype(np.int64), (RAIL_UNITS * adc[1]).astype(np.int64)


def write_rx(out, key, v, n_rep, code, delay, snr_db, rng, thresh=STS_THRESH_RESET,
             floor=STS_FLOOR_RESET, adc_gain=0.8, first_idx=0):
    """Record one received frame and the float receiver's result for it."""
    n_seg = framing.sts_segments(code) or framing.STS_SEGMENTS[2]
    frame = transmit_sts(key, v, n_rep, n_seg)
    re, im = derotated_record(frame, delay, snr_db, adc_gain, rng)
    samples = re + 1j * im
    sfd_index = RECORD_LEAD + frame.sfd_offset + int(np.floor(delay))
    correlation, energy = sts_correlate(samples, sfd_index, frame.chips, n_seg)
    result = sts_first_path(correlation, energy, thresh, floor)

    out = Path(out)
    out.mkdir(parents=True, exist_ok=True)
    (out / "samples.txt").write_text("\n".join(f"{a} {b}" for a, b in zip(re, im)) + "\n")
    info = dict(first_idx=first_idx, sfd_idx=first_idx + sfd_index, n_rep=n_rep, sts_seg=code,
                n_seg=n_seg, sts_thresh=thresh, sts_floor=floor, delay=int(round(1000 * delay)))
    lines = [f"{name}={value}" for name, value in info.items()]
    lines += register_lines("key", frame.key) + register_lines("v", frame.v)
    (out / "frame.txt").write_text("\n".join(lines) + "\n")

    corr = [f"{lag} {int(a.real)} {int(a.imag)} {int(p)}"
            for lag, a, p in zip(STS_LAGS, result.correlation, result.power)]
    (out / "corr.txt").write_text("\n".join(corr) + "\n")
    values = dict(found=int(result.found), energy=int(result.energy),
                  first_lag=result.first_lag if result.found else 0,
                  peak_lag=result.peak_lag if result.found else 0,
                  delta=result.fraction, quality=result.quality,
                  ts_sts=sts_time(first_idx + sfd_index, result) % TIME_MOD if result.found else 0)
    (out / "result.txt").write_text("".join(f"{name}={value}\n" for name, value in values.items()))
    return result


# ------------------------------------------------------------------------------
# Command line
# ------------------------------------------------------------------------------
def parse_arguments(argv):
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("kind", choices=("tx", "aes", "chips", "rx", "attack"))
    parser.add_argument("--out", type=Path, required=True, help="output folder")
    parser.add_argument("--seed", type=int, default=1, help="seed of keys, V and data")
    parser.add_argument("--key", help="session key, 32 hex digits")
    parser.add_argument("--v", help="counter value V, 32 hex digits")
    parser.add_argument("--seg", type=int, default=0, choices=range(4), help="STS_SEG code")
    parser.add_argument("--nrep", type=int, default=16, help="tx: preamble pairs, 16 to 128")
    parser.add_argument("--lane", type=int, default=0, choices=range(LANES),
                        help="tx: DAC lane of the first sample (recorded in frame.txt)")
    parser.add_argument("--after", type=int, default=0,
                        help="tx, attack: earlier frames of the session sent from --v")
    parser.add_argument("--count", type=int, default=64, help="aes: blocks")
    parser.add_argument("--frames", type=int, default=1, help="chips: frames back to back")
    parser.add_argument("--advance", type=int, default=8,
                        help="attack: samples by which the copy leads the frame")
    parser.add_argument("--copy-level", type=float, default=1.0,
                        help="attack: amplitude of the copy against the frame")
    parser.add_argument("--field", choices=("pairs", "gap"),
                        help="attack: signal in place of the STS chips")
    parser.add_argument("--delay", type=float, default=3.25, help="rx: path delay, samples")
    parser.add_argument("--snr", type=float, help="rx: SNR per sample in dB, none when not given")
    parser.add_argument("--thresh", type=int, default=STS_THRESH_RESET,
                        help="rx: STS_THRESH, 1/8 steps")
    parser.add_argument("--floor", type=int, default=STS_FLOOR_RESET, help="rx: STS_FLOOR")
    args = parser.parse_args(argv)
    if args.kind in ("tx", "attack") and args.seg == 3:
        parser.error("STS_SEG code 3 sends no frame")
    if not framing.MIN_N_REP <= args.nrep <= framing.MAX_N_REP:
        parser.error("--nrep must be 16 to 128")
    return args


def session(args, rng):
    key = bytes.fromhex(args.key) if args.key else rng.integers(0, 256, 16, np.uint8).tobytes()
    v = int(args.v, 16) if args.v else int.from_bytes(
        rng.integers(0, 256, 16, np.uint8).tobytes(), "big")
    return key, v


def main(argv=None):
    args = parse_arguments(argv)
    rng = np.random.default_rng(args.seed)
    if args.kind == "aes":
        write_aes(args.out, args.count, rng)
        return 0
    key, v = session(args, rng)
    if args.kind in ("tx", "attack"):
        for _ in range(args.after):
            v = sts.advance(v, framing.sts_segments(args.seg))
    if args.kind == "tx":
        write_tx(args.out, key, v, args.nrep, args.seg, args.lane)
    elif args.kind == "attack":
        write_attack(args.out, key, v, args.nrep, args.seg, args.advance, args.copy_level,
                     args.field, rng)
    elif args.kind == "rx":
        write_rx(args.out, key, v, args.nrep, args.seg, args.delay, args.snr, rng, args.thresh,
                 args.floor)
    else:
        write_chips(args.out, key, v, args.seg, args.frames)
    return 0


if __name__ == "__main__":
    sys.exit(main())
