# ==============================================================================
# rx_float.py : floating-point receiver with known timing and taps
# ==============================================================================

import dataclasses

import numpy as np

from . import framing
from .codes import CCDM_SIZE, MCIDS_SIZE, codeset_matrix, hadamard, scrambler_sequence
from .mapping import CONSTELLATION_SCALE, HEADER_RATE, RATES, soft_demap
from .tx import DATA_POSITIONS, MCIDS_PER_BLOCK, PILOT_POSITIONS, PILOT_VALUES

CHIPS_PER_MCIDS = MCIDS_SIZE * MCIDS_SIZE
CHIP_STEP = 2
CODESET_GAIN = 64


@dataclasses.dataclass(frozen=True)
class Finger:
    """One resolved path: delay in samples after the direct path, complex gain."""
    delay: int
    weight: complex


@dataclasses.dataclass
class RxResult:
    header_value: int
    rate: int
    mhr_len: int
    payload_len: int
    header_valid: bool
    hcs_ok: bool = False
    crc_ok: bool = False
    mhr: bytes = b""
    payload: bytes = b""
    header_llr: np.ndarray = None
    payload_llr: np.ndarray = None
    noise_var: float = float("nan")

    @property
    def link_quality(self):
        """Mean LLR magnitude over header and payload."""
        parts = [llr for llr in (self.header_llr, self.payload_llr) if llr is not None]
        if not parts:
            return 0.0
        return float(np.mean(np.abs(np.concatenate(parts))))


# ------------------------------------------------------------------------------
# Despreading and combining
# ------------------------------------------------------------------------------
def _take(samples, index):
    """Samples at index, zero outside the record."""
    inside = (index >= 0) & (index < len(samples))
    taken = np.zeros(index.shape, dtype=np.complex128)
    taken[inside] = samples[index[inside]]
    return taken


def despread(samples, start, fingers, first_block, blocks, chip_samples=1):
    """MRC-combined MCIDS symbols q, shape (blocks, 8, 16).

    start is the index of the SFD reference on the first finger's path. Each
    finger keeps chip_samples samples per chip (1 or 2) at its own delay.
    """
    samples = np.asarray(samples, dtype=np.complex128)
    block = np.arange(first_block, first_block + blocks)[:, None, None]
    group = np.arange(MCIDS_PER_BLOCK)[None, :, None]
    chip = np.arange(CHIPS_PER_MCIDS)[None, None, :]
    base = (start + framing.BLOCK_SAMPLES * block + framing.MCIDS_SAMPLES * group
            + CHIP_STEP * chip)
    walsh = hadamard()

    combined = np.zeros((blocks, MCIDS_PER_BLOCK, MCIDS_SIZE), dtype=np.complex128)
    energy = 0.0
    for finger in fingers:
        received = sum(_take(samples, base + finger.delay + offset)
                       for offset in range(chip_samples)) / chip_samples
        received = received.reshape(blocks, MCIDS_PER_BLOCK, MCIDS_SIZE, MCIDS_SIZE)
        symbols = (received * walsh).sum(axis=2) / MCIDS_SIZE
        combined += np.conj(finger.weight) * symbols
        energy += abs(finger.weight) ** 2
    return combined / energy


def remove_pilots(q):
    """Return (v, pilot error variance) from MCIDS symbols q."""
    pilots = q[:, :, list(PILOT_POSITIONS)]
    error = pilots - np.array(PILOT_VALUES)
    noise_var = float(np.mean(np.abs(error) ** 2))
    v = q[:, :, list(DATA_POSITIONS)].reshape(q.shape[0], CCDM_SIZE)
    return v, noise_var


def ccdm_inverse(v, rate):
    """Unit-power symbols from DAC-scaled CCDM outputs, through C^T."""
    p = v @ codeset_matrix().astype(np.float64) / CODESET_GAIN
    p = p * 4096.0 / (rate.gain * CONSTELLATION_SCALE)
    return p[:, ::rate.prespread].reshape(-1)


def symbol_noise_var(noise_var_v, rate):
    return noise_var_v / CODESET_GAIN * (4096.0 / (rate.gain * CONSTELLATION_SCALE)) ** 2


def section_llr(samples, start, fingers, first_block, blocks, rate, chip_samples=1):
    """LLRs (before descrambling) and symbol noise variance of a run of blocks."""
    q = despread(samples, start, fingers, first_block, blocks, chip_samples)
    v, noise_var_v = remove_pilots(q)
    symbols = ccdm_inverse(v, rate)
    noise_var = symbol_noise_var(noise_var_v, rate)
    return soft_demap(symbols, rate.bits_per_symbol, noise_var), noise_var


def hard_bits(llr):
    return (np.asarray(llr) < 0).astype(np.uint8)


# ------------------------------------------------------------------------------
# Frame decoding
# ------------------------------------------------------------------------------
def receive(samples, start, fingers, chip_samples=1, known_header=None):
    """Decode the header and payload sections of one frame.

    known_header, a (rate, mhr_len, payload_len) tuple, sizes the sections in
    place of the decoded PHY header (for BER runs). The decoded header is
    reported either way.
    """
    fingers = list(fingers)

    # PHY header
    header_llr, _ = section_llr(samples, start, fingers, 0, 1, HEADER_RATE, chip_samples)
    header_value = framing.bits_to_value(hard_bits(header_llr))
    rate, mhr_len, payload_len, valid = framing.parse_phy_header(header_value)
    result = RxResult(header_value=header_value, rate=rate, mhr_len=mhr_len,
                      payload_len=payload_len, header_valid=valid)
    if known_header is not None:
        rate, mhr_len, payload_len = known_header
    elif not valid:
        result.header_llr = header_llr
        return result

    # MAC header and HCS
    n_header = framing.header_blocks(mhr_len)
    llr, _ = section_llr(samples, start, fingers, 1, n_header - 1, HEADER_RATE, chip_samples)
    scrambler = scrambler_sequence(len(llr) + 8 * payload_len + framing.CRC32_BITS
                                   + RATES[rate].bits_per_block)
    llr = llr * (1.0 - 2.0 * scrambler[:len(llr)])
    bits = hard_bits(llr)
    mhr = framing.bits_to_octets(bits[:8 * mhr_len])
    received_hcs = framing.bits_to_hcs(bits[8 * mhr_len:8 * mhr_len + framing.HCS_BITS])
    result.mhr = mhr
    result.hcs_ok = received_hcs == framing.hcs(header_value, mhr)
    result.header_llr = np.concatenate([header_llr, llr])
    offset = len(llr)

    # Payload and CRC-32
    payload_rate = RATES[rate]
    n_payload = framing.payload_blocks(payload_len, payload_rate.bits_per_block)
    llr, noise_var = section_llr(samples, start, fingers, n_header, n_payload, payload_rate,
                                 chip_samples)
    llr = llr * (1.0 - 2.0 * scrambler[offset:offset + len(llr)])
    bits = hard_bits(llr)
    payload = framing.bits_to_octets(bits[:8 * payload_len])
    received_crc = framing.bits_to_octets(bits[8 * payload_len:8 * payload_len + 32])
    result.payload = payload
    result.crc_ok = received_crc == framing.crc32_octets(payload)
    result.payload_llr = llr
    result.noise_var = noise_var
    return result
