#!/usr/bin/env python3
# ==============================================================================
# gen_rx_fault_vectors.py : frames with header or check faults
# ==============================================================================
"""Write one receive test case whose frame the device's transmitter would not send.

The files are those of gen_tx_vectors.py: DIR/packet.txt holds the MAC header
and payload octets that are actually sent, DIR/dac.txt the frame's samples and
DIR/frame.txt its key=value lines. There rate is the header's rate code and
payload_len the payload octets sent. frame.txt adds fault, section_rate,
hdr_payload_len (the header's payload length), expect_flags (the RX trailer
flags that the interface specification gives for the frame) and expect_octets
(the data octets of its RX packet).

Faults:
  rate6, rate7  header rate code 6 or 7, payload section at --rate
  mhr           --mhr of 17 to 31 octets, all sent and covered by the HCS
  len           header payload length --field-len (default 1501), the payload
                section carrying only --len octets
  hcs           one HCS bit inverted
  crc           one CRC-32 bit inverted
  none          a good frame
"""

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

from gen_tx_vectors import packet_lines, write_dac  # noqa: E402
from mub_model import framing  # noqa: E402
from mub_model.faults import transmit_faulty  # noqa: E402

FAULTS = ("rate6", "rate7", "mhr", "len", "hcs", "crc", "none")
HCS_ERR = 1 << 0
CRC_ERR = 1 << 1
HDR_INVALID = 1 << 2
HCS_FLIP = 0x0100
CRC_FLIP = 0x0001_0000


def parse_arguments(argv):
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--fault", required=True, choices=FAULTS)
    parser.add_argument("--rate", type=int, required=True, help="rate code of the payload section")
    parser.add_argument("--mhr", type=int, required=True, help="MAC header octets, 0 to 31")
    parser.add_argument("--len", type=int, required=True, dest="length",
                        help="payload octets sent, 0 to 1500")
    parser.add_argument("--field-len", type=int, default=1501,
                        help="header payload length of the len fault, 1501 to 16383")
    parser.add_argument("--nrep", type=int, required=True, help="preamble pairs, 16 to 128")
    parser.add_argument("--seed", type=int, required=True, help="seed of the packet octets")
    parser.add_argument("--out", type=Path, required=True, help="output folder")
    args = parser.parse_args(argv)

    if not 0 <= args.rate <= 5:
        parser.error("--rate must be 0 to 5")
    if args.fault == "mhr":
        if not framing.MAX_MHR_LEN < args.mhr <= 31:
            parser.error("the mhr fault needs --mhr of 17 to 31")
    elif not 0 <= args.mhr <= framing.MAX_MHR_LEN:
        parser.error("--mhr must be 0 to 16")
    if not 0 <= args.length <= framing.MAX_PAYLOAD_LEN:
        parser.error("--len must be 0 to 1500")
    if args.fault == "len" and not framing.MAX_PAYLOAD_LEN < args.field_len < 1 << 14:
        parser.error("--field-len must be 1501 to 16383")
    return args


def build(args, mhr, payload):
    rate = args.rate
    payload_field = None
    hcs_value = None
    crc_value = None
    if args.fault in ("rate6", "rate7"):
        rate = int(args.fault[-1])
    elif args.fault == "len":
        payload_field = args.field_len
    elif args.fault == "hcs":
        hcs_value = framing.hcs(framing.phy_header(rate, len(mhr), len(payload)), mhr) ^ HCS_FLIP
    elif args.fault == "crc":
        crc_value = framing.crc32(payload) ^ CRC_FLIP
    return transmit_faulty(rate, mhr, payload, args.nrep, payload_field=payload_field,
                           hcs_value=hcs_value, crc_value=crc_value, section_rate=args.rate)


def expected_outcome(frame):
    """Trailer flags and data octets of the RX packet, from the header and checks."""
    rate, mhr_len, payload_len, valid = framing.parse_phy_header(frame.header_value)
    if not valid:
        return HDR_INVALID, 0
    if frame.hcs != framing.hcs(frame.header_value, frame.mhr):
        return HCS_ERR, 0
    flags = 0 if frame.crc32 == framing.crc32(frame.payload) else CRC_ERR
    return flags, mhr_len + payload_len


def main(argv=None):
    args = parse_arguments(argv)
    rng = np.random.default_rng(args.seed)
    args.out.mkdir(parents=True, exist_ok=True)

    # Packet and frame
    data = rng.integers(0, 256, args.mhr + args.length, dtype=np.uint8).tobytes()
    mhr, payload = data[:args.mhr], data[args.mhr:]
    frame = build(args, mhr, payload)
    lines = packet_lines(data) if data else ["00000000 0 1"]
    (args.out / "packet.txt").write_text("\n".join(lines) + "\n")
    write_dac(args.out / "dac.txt", frame.iq)

    # Frame description
    flags, octets = expected_outcome(frame)
    _, _, hdr_payload_len, _ = framing.parse_phy_header(frame.header_value)
    info = dict(rate=frame.rate, mhr_len=len(mhr), payload_len=len(payload), n_rep=args.nrep,
                lane=0, samples=frame.num_samples, sfd_offset=frame.sfd_offset, hcs=frame.hcs,
                crc32=frame.crc32, fault=args.fault, section_rate=args.rate,
                hdr_payload_len=hdr_payload_len, expect_flags=flags, expect_octets=octets)
    (args.out / "frame.txt").write_text("".join(f"{key}={value}\n" for key, value in info.items()))
    return 0


if __name__ == "__main__":
    sys.exit(main())
