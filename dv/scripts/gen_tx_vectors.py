#!/usr/bin/env python3
# ==============================================================================
# gen_tx_vectors.py : transmit packet and expected DAC samples
# ==============================================================================
"""Write one transmit test case from the reference model.

DIR/packet.txt holds one AXI4-Stream beat per line as DATA_HEX KEEP_HEX LAST
(octet 0 in bits 7:0, unused octets of the last beat zero). The packet is the
MAC header octets followed by the payload octets, drawn from the seed.
DIR/dac.txt holds one line per frame sample, from the first, as "re im" in
signed decimal. DIR/frame.txt holds key=value lines in decimal: rate, mhr_len,
payload_len, n_rep, lane, samples, sfd_offset, hcs and crc32, then model_decode,
which is 1 when the floating-point receiver model decodes the frame without
error from its own DAC samples. At rate code 5 the DAC sets a small error
floor, so a loopback test should use a seed with model_decode=1.
"""

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from mub_model import framing, transmit  # noqa: E402
from mub_model.rx_float import Finger, receive  # noqa: E402
from mub_model.tx import DAC_LIMIT  # noqa: E402

LANES = 3
BEAT_OCTETS = 4
CUT_PACKET_LEN = 2100

BAD_LEN_HELP = """\
write a packet whose length does not fit the MAC header length, for error
tests. MODE long (the default when the flag is given bare) writes M + 1,501
octets, one past the payload limit. MODE short writes M - 1 octets (needs
--mhr 1 or more). MODE cut writes 2,100 octets, past the 1,516-octet cut on
write. --len is ignored. No frame is sent for such a packet, so dac.txt is
empty and frame.txt gives samples=0, sfd_offset=0, hcs=0 and crc32=0,
payload_len as the packet length less M (-1 for short), then bad_len=MODE
and packet_len=N."""


def parse_arguments(argv):
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--rate", type=int, required=True, help="rate code, 0 to 5")
    parser.add_argument("--mhr", type=int, required=True, help="MAC header octets, 0 to 16")
    parser.add_argument("--len", type=int, required=True, dest="length",
                        help="payload octets, 0 to 1500")
    parser.add_argument("--nrep", type=int, required=True, help="preamble pairs, 16 to 128")
    parser.add_argument("--lane", type=int, required=True,
                        help="DAC lane of the first sample, 0 to 2 (recorded in frame.txt)")
    parser.add_argument("--seed", type=int, required=True, help="seed of the packet octets")
    parser.add_argument("--out", type=Path, required=True, help="output folder")
    parser.add_argument("--bad-len", nargs="?", const="long", choices=("long", "short", "cut"),
                        metavar="MODE", help=BAD_LEN_HELP)
    args = parser.parse_args(argv)

    if not 0 <= args.rate <= 5:
        parser.error("--rate must be 0 to 5")
    if not 0 <= args.mhr <= framing.MAX_MHR_LEN:
        parser.error("--mhr must be 0 to 16")
    if not 0 <= args.length <= framing.MAX_PAYLOAD_LEN and args.bad_len is None:
        parser.error("--len must be 0 to 1500")
    if not framing.MIN_N_REP <= args.nrep <= framing.MAX_N_REP:
        parser.error("--nrep must be 16 to 128")
    if not 0 <= args.lane < LANES:
        parser.error("--lane must be 0 to 2")
    if args.bad_len == "short" and args.mhr == 0:
        parser.error("--bad-len short needs --mhr 1 or more")
    return args


def packet_lines(octets):
    lines = []
    for start in range(0, max(len(octets), 1), BEAT_OCTETS):
        chunk = octets[start:start + BEAT_OCTETS]
        data = int.from_bytes(chunk.ljust(BEAT_OCTETS, b"\0"), "little")
        keep = (1 << len(chunk)) - 1
        last = int(start + BEAT_OCTETS >= len(octets))
        lines.append(f"{data:08x} {keep:x} {last}")
    return lines


def write_dac(path, iq):
    # One string per possible (re, im) pair keeps long frames fast to write
    span = 2 * DAC_LIMIT + 1
    table = np.array([f"{re} {im}" for re in range(-DAC_LIMIT, DAC_LIMIT + 1)
                      for im in range(-DAC_LIMIT, DAC_LIMIT + 1)])
    index = (iq[:, 0] + DAC_LIMIT) * span + (iq[:, 1] + DAC_LIMIT)
    path.write_text("\n".join(table[index]) + "\n")


def decodes_cleanly(frame):
    result = receive(frame.samples, frame.sfd_offset, [Finger(0, 1.0)])
    return (result.header_valid and result.hcs_ok and result.crc_ok
            and result.mhr == frame.mhr and result.payload == frame.payload)


def bad_packet_length(mode, mhr_len):
    if mode == "long":
        return mhr_len + framing.MAX_PAYLOAD_LEN + 1
    if mode == "short":
        return mhr_len - 1
    return CUT_PACKET_LEN


def main(argv=None):
    args = parse_arguments(argv)
    rng = np.random.default_rng(args.seed)
    args.out.mkdir(parents=True, exist_ok=True)

    # Packet
    if args.bad_len:
        packet_len = bad_packet_length(args.bad_len, args.mhr)
    else:
        packet_len = args.mhr + args.length
    packet = rng.integers(0, 256, packet_len, dtype=np.uint8).tobytes()
    if packet_len == 0:
        # An empty packet still takes one beat, with no octet enabled
        lines = ["00000000 0 1"]
    else:
        lines = packet_lines(packet)
    (args.out / "packet.txt").write_text("\n".join(lines) + "\n")

    # Bad length: no frame
    if args.bad_len:
        (args.out / "dac.txt").write_text("")
        info = dict(rate=args.rate, mhr_len=args.mhr, payload_len=packet_len - args.mhr,
                    n_rep=args.nrep, lane=args.lane, samples=0, sfd_offset=0, hcs=0,
                    crc32=0)
        text = "".join(f"{key}={value}\n" for key, value in info.items())
        text += f"bad_len={args.bad_len}\npacket_len={packet_len}\n"
        (args.out / "frame.txt").write_text(text)
        return 0

    # Frame
    frame = transmit(args.rate, packet[:args.mhr], packet[args.mhr:], args.nrep)
    write_dac(args.out / "dac.txt", frame.iq)
    info = dict(rate=args.rate, mhr_len=args.mhr, payload_len=args.length, n_rep=args.nrep,
                lane=args.lane, samples=frame.num_samples, sfd_offset=frame.sfd_offset,
                hcs=frame.hcs, crc32=frame.crc32, model_decode=int(decodes_cleanly(frame)))
    if not info["model_decode"]:
        print("warning: the receiver model does not decode this frame cleanly", file=sys.stderr)
    (args.out / "frame.txt").write_text("".join(f"{key}={value}\n" for key, value in info.items()))
    return 0


if __name__ == "__main__":
    sys.exit(main())
