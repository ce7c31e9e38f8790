#!/usr/bin/env python3
# ==============================================================================
# ber_frames.py : RTL and float receiver frame by frame
# ==============================================================================
"""Compare the RTL and the floating-point receiver frame by frame.

The inputs are the float.csv files that ber_float.py writes into the record
folders of a run. A frame fails for a receiver when its header is lost or
its CRC-32 fails. The model column is the reference model's own decode of
the transmitted DAC samples (model_decode of the vector set), which holds
the DAC's rounding and saturation and nothing of the channel.

Every failed frame is listed, with the rank of the float receiver's weakest
soft value (the smallest payload LLR magnitude over the median, ber_float's
weakest column) among all frames, rank 1 being the frame nearest to failing.
For a frame that the RTL fails and the float
receiver decodes, the float receiver is run again on the recorded samples,
and its soft values are printed at the bits that the RTL delivered wrong
(delivered_<n>.hex of the record), against the smallest magnitude over the
whole payload. Exit status 1 means such a frame, a record that cannot be
read, or no frames.
"""

import argparse
import csv
import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from mub_model import framing  # noqa: E402
from mub_model.rx_float import receive_frame  # noqa: E402

FIELDS = ("rtl_crc_ok", "float_crc_ok", "rtl_errors", "float_errors")


class FramesError(Exception):
    pass


def read_rows(paths):
    rows = []
    for path in paths:
        if not path.is_file():
            raise FramesError(f"{path}: no such file")
        with path.open(newline="") as handle:
            for row in csv.DictReader(handle):
                try:
                    for field in FIELDS:
                        row[field] = int(row[field])
                except (KeyError, ValueError):
                    raise FramesError(f"{path}: cannot parse {row!r}") from None
                row["folder"] = path.parent
                rows.append(row)
    if not rows:
        raise FramesError("no frames")
    return rows


def interval(failures, frames):
    """Frame error rate and its 95 % interval (Wilson)."""
    rate = failures / frames
    z = 1.96
    centre = (rate + z * z / (2 * frames)) / (1 + z * z / frames)
    half = z * math.sqrt(rate * (1 - rate) / frames + z * z / (4 * frames * frames)) / (
        1 + z * z / frames)
    return rate, max(0.0, centre - half), centre + half


def soft_margin(row):
    """Float receiver soft values at the bits that the RTL delivered wrong."""
    folder = row["folder"]
    sent = (folder / row["payload_file"]).read_text().split()
    sent = bytes(int(octet, 16) for octet in sent)
    delivered_path = folder / f"delivered_{row['frame']}.hex"
    if not delivered_path.is_file():
        return f"  no {delivered_path.name}, so no bit positions"
    delivered = bytes(int(octet, 16) for octet in delivered_path.read_text().split())

    data = np.fromfile(folder / row["adc_file"], sep=" ", dtype=np.int64).reshape(-1, 3)
    samples = data[:, 1] + 1j * data[:, 2]
    frames_row = next(r for r in csv.DictReader((folder / "frames.csv").open())
                      if r["frame"] == row["frame"])
    result, _ = receive_frame(samples, int(frames_row["n_rep"]),
                              carrier_ratio=float(frames_row["carrier_ratio"]))
    sent_bits = framing.octets_to_bits(sent)
    got_bits = framing.octets_to_bits(delivered[:len(sent)])
    wrong = np.flatnonzero(sent_bits[:len(got_bits)] != got_bits)
    llr = result.payload_llr[:len(sent_bits)]
    lines = [f"  RTL wrong at payload bits {wrong.tolist()}"]
    for bit in wrong:
        lines.append(f"    bit {bit}: sent {sent_bits[bit]}, RTL {got_bits[bit]}, float LLR "
                     f"{llr[bit]:+.2f} (float decides {int(llr[bit] < 0)})")
    lines.append(f"  float receiver: smallest |LLR| over the payload {np.min(np.abs(llr)):.2f}, "
                 f"median {np.median(np.abs(llr)):.2f}")
    return "\n".join(lines)


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("results", type=Path, nargs="+", help="float.csv files of ber_float.py")
    args = parser.parse_args(argv)

    try:
        rows = read_rows(args.results)
    except FramesError as error:
        print(f"FAIL: {error}")
        return 1

    frames = len(rows)
    rtl_failed = [row for row in rows if not row["rtl_crc_ok"]]
    float_failed = [row for row in rows if not row["float_crc_ok"]]
    model_failed = [row for row in rows if row.get("model_decode") == "0"]
    rtl_only = [row for row in rtl_failed if row["float_crc_ok"]]
    float_only = [row for row in float_failed if row["rtl_crc_ok"]]

    print(f"{frames} frames")
    for name, failed in (("RTL", rtl_failed), ("float receiver", float_failed),
                         ("model, DAC samples", model_failed)):
        rate, low, high = interval(len(failed), frames)
        print(f"  {name:20s} {len(failed):4d} failed, frame error rate {rate:.2e} "
              f"(95 %: {low:.1e} to {high:.1e})")
    print(f"  both receivers fail {len(rtl_failed) - len(rtl_only)}, RTL only {len(rtl_only)}, "
          f"float only {len(float_only)}")

    # Rank by the float receiver's weakest soft value, lost or failed frames first
    def weakness(row):
        if not row["float_crc_ok"] or not row.get("weakest"):
            return -1.0
        return float(row["weakest"])
    ranked = sorted(rows, key=weakness)
    rank = {id(row): index + 1 for index, row in enumerate(ranked)}

    failed = {(str(row["folder"]), row["frame"]): row
              for row in rtl_failed + float_failed + model_failed}
    if failed:
        print(f"  {'record':44s}  {'frame':>5}  {'payload':16s}  {'RTL err':>7}  "
              f"{'float err':>9}  {'model':>5}  {'weakest':>8}  {'rank':>5}")
    for row in sorted(failed.values(), key=lambda row: rank[id(row)]):
        print(f"  {row['folder'].name:44s}  {row['frame']:>5}  {row['payload_file']:16s}  "
              f"{row['rtl_errors']:7d}  {row['float_errors']:9d}  {row.get('model_decode', ''):>5}"
              f"  {row.get('weakest') or '-':>8}  {rank[id(row)]:5d}")
    if rtl_failed:
        worst = max(rank[id(row)] for row in rtl_failed)
        print(f"  the RTL fails {len(rtl_failed)} of the {worst} frames with the weakest float "
              f"soft values, and none beyond rank {worst}")

    for row in rtl_only:
        print(f"{row['folder'].name} frame {row['frame']}: float receiver decodes, RTL fails")
        try:
            print(soft_margin(row))
        except (OSError, ValueError, StopIteration) as error:
            print(f"  soft values not read: {error}")
    if rtl_only:
        print(f"FAIL: the RTL fails {len(rtl_only)} frames that the float receiver decodes")
        return 1
    print("PASS: the RTL fails no frame that the float receiver decodes")
    return 0


if __name__ == "__main__":
    sys.exit(main())
