#!/usr/bin/env python3
# ==============================================================================
# gen_sts_vectors.py : AES blocks and STS chips for the sequence unit tests
# ==============================================================================
"""Write expected AES-128 results and STS chip streams for dv/unit/sts.

The cipher is the Python cryptography package, independent of the RTL and of
the reference model. Its output is first checked against the example vectors
of FIPS-197 appendices B and C.1, and the script stops if they differ.

aes   writes aes.hex, one line per block: key, plaintext, ciphertext.
chips writes frame.hex (the key, V and the STS_SEG code, one per line) and
      chips.bin (one chip bit per line, 1 for a -1 chip, chip 0 first) for
      one frame or several back to back, each with V advanced by 16 N_seg.
"""

import argparse
import random
import sys
from pathlib import Path

from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes

FIPS_VECTORS = [
    ("2b7e151628aed2a6abf7158809cf4f3c", "3243f6a8885a308d313198a2e0370734",
     "3925841d02dc09fbdc118597196a0b32"),
    ("000102030405060708090a0b0c0d0e0f", "00112233445566778899aabbccddeeff",
     "69c4e0d86a7b0430d8cdb78070b4c55a"),
]

BLOCK_CHIPS = 128
SEGMENT_BLOCKS = 16
COUNTER_MASK = (1 << 32) - 1


def encrypt(key, block):
    encryptor = Cipher(algorithms.AES(key), modes.ECB()).encryptor()
    return encryptor.update(block) + encryptor.finalize()


def check_cipher():
    for key, block, expected in FIPS_VECTORS:
        got = encrypt(bytes.fromhex(key), bytes.fromhex(block)).hex()
        if got != expected:
            sys.exit(f"gen_sts_vectors: cipher gives {got} for FIPS-197 key {key}, "
                     f"expected {expected}")


def segments(code):
    return {0: 1, 1: 2, 2: 4, 3: 4}[code]


def frame_chips(key, v, code):
    high = v & ~COUNTER_MASK
    bits = []
    for j in range(SEGMENT_BLOCKS * segments(code)):
        counter = high | ((v + j) & COUNTER_MASK)
        word = int.from_bytes(encrypt(key, counter.to_bytes(16, "big")), "big")
        bits += [(word >> (BLOCK_CHIPS - 1 - n)) & 1 for n in range(BLOCK_CHIPS)]
    return bits


def write_aes(args, rng):
    lines = []
    for _ in range(args.count):
        key = rng.randbytes(16)
        block = rng.randbytes(16)
        lines.append(f"{key.hex()} {block.hex()} {encrypt(key, block).hex()}")
    (args.out / "aes.hex").write_text("\n".join(lines) + "\n")


def write_chips(args, rng):
    key = bytes.fromhex(args.key) if args.key else rng.randbytes(16)
    v = int(args.v, 16) if args.v else rng.getrandbits(128)
    frame = [key.hex(), f"{v:032x}", f"{args.seg:x}"]
    bits = []
    for _ in range(args.frames):
        bits += frame_chips(key, v, args.seg)
        v = (v & ~COUNTER_MASK) | ((v + SEGMENT_BLOCKS * segments(args.seg)) & COUNTER_MASK)
    (args.out / "frame.hex").write_text("\n".join(frame) + "\n")
    (args.out / "chips.bin").write_text("\n".join(str(b) for b in bits) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("kind", choices=["aes", "chips"])
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=64, help="aes: blocks")
    parser.add_argument("--key", help="chips: key in hex, random when not given")
    parser.add_argument("--v", help="chips: counter value in hex, random when not given")
    parser.add_argument("--seg", type=int, default=0, choices=range(4),
                        help="chips: STS_SEG code")
    parser.add_argument("--frames", type=int, default=1,
                        help="chips: frames back to back")
    args = parser.parse_args()

    check_cipher()
    rng = random.Random(args.seed)
    args.out.mkdir(parents=True, exist_ok=True)
    if args.kind == "aes":
        write_aes(args, rng)
    else:
        write_chips(args, rng)
    return 0


if __name__ == "__main__":
    sys.exit(main())
