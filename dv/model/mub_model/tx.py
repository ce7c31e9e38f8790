# ==============================================================================
# tx.py : bit-exact transmit chain from packet to DAC samples
# ==============================================================================

import dataclasses

import numpy as np

from . import framing, sts
from .codes import (CCDM_SIZE, MCIDS_SIZE, codeset_matrix, hadamard,
                    preamble_chips, scrambler_sequence)
from .mapping import HEADER_RATE, RATES, map_bits

# ------------------------------------------------------------------------------
# Amplitudes and DAC
# ------------------------------------------------------------------------------
PREAMBLE_AMPLITUDE = 10
STS_AMPLITUDE = 10
PILOT_VALUES = (10, -10, 10, -10)
PILOT_POSITIONS = (0, 4, 8, 12)
DATA_POSITIONS = tuple(m for m in range(MCIDS_SIZE) if m not in PILOT_POSITIONS)
DAC_LIMIT = 31
SAMPLES_PER_CHIP = 2
MCIDS_PER_BLOCK = CCDM_SIZE // len(DATA_POSITIONS)


class FrameSamples:
    """DAC samples of a frame held in iq, with its N_rep."""

    @property
    def samples(self):
        """Complex DAC samples with integer parts."""
        return self.iq[:, 0] + 1j * self.iq[:, 1]

    @property
    def sfd_offset(self):
        return framing.sfd_offset(self.n_rep)

    @property
    def num_samples(self):
        return len(self.iq)


@dataclasses.dataclass
class TxFrame(FrameSamples):
    rate: int
    mhr: bytes
    payload: bytes
    n_rep: int
    header_value: int
    hcs: int
    crc32: int
    n_header: int
    n_payload: int
    block_bits: list
    block_rates: list
    block_dac: np.ndarray
    iq: np.ndarray


# ------------------------------------------------------------------------------
# Block stages
# ------------------------------------------------------------------------------
def prespread(re, im, factor):
    """Place d_i at p[P i] of 96-symbol blocks; returns (blocks, 96) arrays."""
    symbols_per_block = CCDM_SIZE // factor
    blocks = len(re) // symbols_per_block
    p_re = np.zeros((blocks, CCDM_SIZE), dtype=np.int64)
    p_im = np.zeros((blocks, CCDM_SIZE), dtype=np.int64)
    p_re[:, ::factor] = np.reshape(re, (blocks, symbols_per_block))
    p_im[:, ::factor] = np.reshape(im, (blocks, symbols_per_block))
    return p_re, p_im


def ccdm(p):
    """y[n] = sum over i of C[n][i] p[i], one block per row."""
    # Float products are exact here (integers far below 2^53) and much faster
    y = p.astype(np.float64) @ codeset_matrix().T.astype(np.float64)
    return np.rint(y).astype(np.int64)


def dac_scale(y, gain):
    return np.clip((y * gain + 2048) // 4096, -DAC_LIMIT, DAC_LIMIT)


def insert_pilots(v):
    """(blocks, 96) complex values to (blocks, 8, 16) MCIDS symbols q."""
    blocks = v.shape[0]
    q = np.zeros((blocks, MCIDS_PER_BLOCK, MCIDS_SIZE), dtype=v.dtype)
    q[:, :, list(DATA_POSITIONS)] = v.reshape(blocks, MCIDS_PER_BLOCK, len(DATA_POSITIONS))
    q[:, :, list(PILOT_POSITIONS)] = np.array(PILOT_VALUES, dtype=v.dtype)
    return q


def mcids_spread(q):
    """Chip 16 j + m carries B[j][m] q[m]; returns chips in send order."""
    chips = hadamard()[None, None, :, :] * q[:, :, None, :]
    return chips.reshape(-1)


def section_dac(bits, rate):
    """DAC-scaled CCDM outputs v, (blocks, 96) complex int."""
    re, im = map_bits(bits, rate.bits_per_symbol)
    p_re, p_im = prespread(re, im, rate.prespread)
    v_re = dac_scale(ccdm(p_re), rate.gain)
    v_im = dac_scale(ccdm(p_im), rate.gain)
    return v_re + 1j * v_im


# ------------------------------------------------------------------------------
# Frame
# ------------------------------------------------------------------------------
def _pad(bits, multiple):
    extra = (-len(bits)) % multiple
    return np.concatenate([bits, np.zeros(extra, dtype=np.uint8)])


def check_arguments(rate, mhr, payload, n_rep):
    if not 0 <= rate < len(RATES):
        raise ValueError(f"rate code {rate} is outside 0 to 5")
    if len(mhr) > framing.MAX_MHR_LEN:
        raise ValueError(f"MAC header of {len(mhr)} octets is over 16")
    if len(payload) > framing.MAX_PAYLOAD_LEN:
        raise ValueError(f"payload of {len(payload)} octets is over 1,500")
    if not framing.MIN_N_REP <= n_rep <= framing.MAX_N_REP:
        raise ValueError(f"N_rep {n_rep} is outside 16 to 128")


def transmit(rate, mhr, payload, n_rep, header_value=None):
    """Build one frame.

    header_value replaces the PHY header that is sent (and covered by the
    HCS), to make frames with invalid header fields for receive tests. The
    sections are still sized and mapped from rate, mhr and payload.
    """
    mhr = bytes(mhr)
    payload = bytes(payload)
    check_arguments(rate, mhr, payload, n_rep)
    payload_rate = RATES[rate]

    # Header fields and checks
    if header_value is None:
        header_value = framing.phy_header(rate, len(mhr), len(payload))
    header_check = framing.hcs(header_value, mhr)
    payload_check = framing.crc32(payload)

    # Scrambled stream
    header_stream = _pad(np.concatenate([framing.octets_to_bits(mhr),
                                         framing.hcs_to_bits(header_check)]),
                         HEADER_RATE.bits_per_block)
    payload_stream = _pad(np.concatenate([framing.octets_to_bits(payload),
                                          framing.octets_to_bits(framing.crc32_octets(payload))]),
                          payload_rate.bits_per_block)
    stream = np.concatenate([header_stream, payload_stream])
    stream ^= scrambler_sequence(len(stream))
    header_bits = np.concatenate([framing.value_to_bits(header_value, framing.HEADER_BITS),
                                  stream[:len(header_stream)]])
    payload_bits = stream[len(header_stream):]

    # Blocks
    n_header = len(header_bits) // HEADER_RATE.bits_per_block
    n_payload = len(payload_bits) // payload_rate.bits_per_block
    block_bits = (list(header_bits.reshape(n_header, -1))
                  + list(payload_bits.reshape(n_payload, -1)))
    block_rates = [HEADER_RATE.code] * n_header + [rate] * n_payload
    block_dac = np.concatenate([section_dac(header_bits, HEADER_RATE),
                                section_dac(payload_bits, payload_rate)])

    # Chips and samples
    data_chips = mcids_spread(insert_pilots(block_dac))
    preamble = (PREAMBLE_AMPLITUDE * preamble_chips(n_rep)).astype(np.complex128)
    chips = np.concatenate([preamble, data_chips])
    chips = np.repeat(chips, SAMPLES_PER_CHIP)
    iq = np.stack([chips.real, chips.imag], axis=1).astype(np.int64)

    return TxFrame(rate=rate, mhr=mhr, payload=payload, n_rep=n_rep,
                   header_value=header_value, hcs=header_check, crc32=payload_check,
                   n_header=n_header, n_payload=n_payload, block_bits=block_bits,
                   block_rates=block_rates, block_dac=block_dac, iq=iq)


def frame_samples(rate, mhr, payload, n_rep):
    """Return (complex DAC samples, SFD offset) of one frame."""
    frame = transmit(rate, mhr, payload, n_rep)
    return frame.samples, frame.sfd_offset


# ------------------------------------------------------------------------------
# STS frame
# ------------------------------------------------------------------------------
@dataclasses.dataclass
class StsFrame(FrameSamples):
    key: bytes
    v: int
    n_rep: int
    n_seg: int
    chips: np.ndarray
    iq: np.ndarray

    @property
    def next_v(self):
        """Counter value of the next STS frame."""
        return sts.advance(self.v, self.n_seg)

    def chip_start(self, segment):
        return framing.sts_chip_start(self.n_rep, segment)


def transmit_sts(key, v, n_rep, n_seg):
    """Build one STS frame: preamble, SFD, then N_seg gaps each followed by 2,048 chips."""
    if not framing.MIN_N_REP <= n_rep <= framing.MAX_N_REP:
        raise ValueError(f"N_rep {n_rep} is outside 16 to 128")
    if n_seg not in framing.STS_SEGMENTS.values():
        raise ValueError(f"N_seg {n_seg} is not 1, 2 or 4")
    key = sts.as_bytes(key)
    v = sts.counter_value(v)
    if not sts.counter_fits(v, n_seg):
        raise ValueError(f"counter {v & sts.COUNTER_MASK:08x} has no room for {n_seg} segments")
    chips = sts.chips(key, v, n_seg)

    # Preamble and SFD, then gap and chips per segment
    parts = [PREAMBLE_AMPLITUDE * preamble_chips(n_rep)]
    gap_chips = framing.STS_GAP_SAMPLES // SAMPLES_PER_CHIP
    for segment in np.split(chips, n_seg):
        parts.append(np.zeros(gap_chips, dtype=np.int64))
        parts.append(STS_AMPLITUDE * segment)
    rail = np.repeat(np.concatenate(parts), SAMPLES_PER_CHIP)
    iq = np.stack([rail, np.zeros_like(rail)], axis=1).astype(np.int64)

    return StsFrame(key=key, v=v, n_rep=n_rep, n_seg=n_seg, chips=chips, iq=iq)
