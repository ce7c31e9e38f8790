# ==============================================================================
# faults.py : frames with invalid headers or failing checks
# ==============================================================================

import numpy as np

from . import framing
from .codes import preamble_chips, scrambler_sequence
from .mapping import HEADER_RATE, RATES
from .tx import (PREAMBLE_AMPLITUDE, SAMPLES_PER_CHIP, TxFrame, _pad, insert_pilots,
                 mcids_spread, section_dac)

MHR_FIELD_MAX = (1 << framing.MHR_FIELD[1]) - 1
LENGTH_FIELD_MAX = (1 << framing.LENGTH_FIELD[1]) - 1
FALLBACK_SECTION_RATE = 3


def transmit_faulty(rate, mhr, payload, n_rep, payload_field=None, hcs_value=None,
                    crc_value=None, section_rate=None):
    """Build a frame that the device's own transmitter would refuse to send.

    rate is the header's rate code, 0 to 7. mhr may hold up to 31 octets and is
    sent whole, so the HCS covers it. payload_field replaces the header's
    payload length, and payload is what is actually sent in the payload
    section, at section_rate (rate itself when it is 0 to 5, else code 3).
    hcs_value and crc_value replace the checks that are sent. The transmit
    chain is otherwise the bit-exact one of tx.transmit.
    """
    mhr = bytes(mhr)
    payload = bytes(payload)
    if not 0 <= rate <= 7:
        raise ValueError(f"rate code {rate} does not fit the 3-bit field")
    if len(mhr) > MHR_FIELD_MAX:
        raise ValueError(f"MAC header of {len(mhr)} octets does not fit the 5-bit field")
    if payload_field is None:
        payload_field = len(payload)
    if not 0 <= payload_field <= LENGTH_FIELD_MAX:
        raise ValueError(f"payload length {payload_field} does not fit the 14-bit field")
    if not framing.MIN_N_REP <= n_rep <= framing.MAX_N_REP:
        raise ValueError(f"N_rep {n_rep} is outside 16 to 128")
    if section_rate is None:
        section_rate = rate if rate < len(RATES) else FALLBACK_SECTION_RATE
    payload_rate = RATES[section_rate]

    # Header fields and checks
    header_value = framing.phy_header(rate, len(mhr), payload_field)
    header_check = framing.hcs(header_value, mhr) if hcs_value is None else hcs_value
    payload_check = framing.crc32(payload) if crc_value is None else crc_value
    crc_octets = payload_check.to_bytes(4, "little")

    # Scrambled stream
    header_stream = _pad(np.concatenate([framing.octets_to_bits(mhr),
                                         framing.hcs_to_bits(header_check)]),
                         HEADER_RATE.bits_per_block)
    payload_stream = _pad(np.concatenate([framing.octets_to_bits(payload),
                                          framing.octets_to_bits(crc_octets)]),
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
    block_rates = [HEADER_RATE.code] * n_header + [section_rate] * n_payload
    block_dac = np.concatenate([section_dac(header_bits, HEADER_RATE),
                                section_dac(payload_bits, payload_rate)])

    # Chips and samples
    data_chips = mcids_spread(insert_pilots(block_dac))
    preamble = (PREAMBLE_AMPLITUDE * preamble_chips(n_rep)).astype(np.complex128)
    chips = np.repeat(np.concatenate([preamble, data_chips]), SAMPLES_PER_CHIP)
    iq = np.stack([chips.real, chips.imag], axis=1).astype(np.int64)

    return TxFrame(rate=rate, mhr=mhr, payload=payload, n_rep=n_rep,
                   header_value=header_value, hcs=header_check, crc32=payload_check,
                   n_header=n_header, n_payload=n_payload, block_bits=block_bits,
                   block_rates=block_rates, block_dac=block_dac, iq=iq)
