# ==============================================================================
# rx_float.py : floating-point RAKE receiver with acquisition
# ==============================================================================

import dataclasses

import numpy as np

from . import framing
from .codes import (CCDM_SIZE, GOLAY_LENGTH, MCIDS_SIZE, SFD_PAIRS, SFD_SIGNS, codeset_matrix,
                    golay_pair, hadamard, scrambler_sequence)
from .mapping import CONSTELLATION_SCALE, HEADER_RATE, RATES, soft_demap
from .tx import (DATA_POSITIONS, MCIDS_PER_BLOCK, PILOT_POSITIONS, PILOT_VALUES,
                 PREAMBLE_AMPLITUDE)

CHIPS_PER_MCIDS = MCIDS_SIZE * MCIDS_SIZE
CHIP_STEP = 2
CODESET_GAIN = 64

# Channel estimate and fingers
SEGMENT_SAMPLES = framing.PAIR_SAMPLES // 2
ESTIMATE_BINS = 1024
PEAK_BIN = 256
ESTIMATE_PAIRS = 8
FINGER_COUNT = 16
CARRIER_PAIRS = 12

# Sampling drift
RESAMPLE_TAPS = 32
RESAMPLE_BETA = 8.0
RESAMPLE_PHASES = 4096
DRIFT_FIT_BLOCKS = 32
DRIFT_REDO_SAMPLES = 0.02

# Pilot loop, per MCIDS block
PHASE_GAIN = 0.25
FREQUENCY_GAIN = 0.01
AMPLITUDE_WEIGHT = 1.0 / 16.0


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


class PilotTracker:
    """Second-order pilot phase loop and pilot amplitude average.

    Blocks must be passed in air order. Each MCIDS block updates the loop
    with its own pilots (all four unless positions names fewer) and is then
    corrected with the updated phase and amplitude, so that the result is in
    DAC units again.
    """

    def __init__(self, phase_gain=PHASE_GAIN, frequency_gain=FREQUENCY_GAIN,
                 amplitude_weight=AMPLITUDE_WEIGHT, positions=PILOT_POSITIONS):
        self.positions = list(positions)
        self.phase_gain = phase_gain
        self.frequency_gain = frequency_gain
        self.amplitude_weight = amplitude_weight
        self.phase = 0.0
        self.frequency = 0.0
        self.amplitude = 1.0
        self.blocks = 0
        self.phases = []

    def correct(self, q):
        values = dict(zip(PILOT_POSITIONS, PILOT_VALUES))
        pilots = np.array([values[m] for m in self.positions], dtype=np.float64)
        flat = q.reshape(-1, MCIDS_SIZE)
        out = np.empty_like(flat)
        for index, block in enumerate(flat):
            z = block[self.positions] @ pilots / (pilots @ pilots)
            predicted = self.phase + self.frequency
            error = float(np.angle(z * np.exp(-1j * predicted)))
            self.frequency += self.frequency_gain * error
            self.phase = predicted + self.phase_gain * error
            self.phases.append(self.phase)

            # running mean at first, then a fixed weight
            self.blocks += 1
            weight = max(1.0 / self.blocks, self.amplitude_weight)
            level = float((z * np.exp(-1j * self.phase)).real)
            self.amplitude += weight * (level - self.amplitude)
            out[index] = block * np.exp(-1j * self.phase) / max(self.amplitude, 1e-9)
        return out.reshape(q.shape)

    def residual_step(self):
        """Carrier left after the loop, in radians per sample, or None.

        The loop phase is never wrapped, so a straight line through it over
        the whole frame gives the frequency that it followed.
        """
        if len(self.phases) < DRIFT_FIT_BLOCKS:
            return None
        slope = np.polyfit(np.arange(len(self.phases)), np.array(self.phases), 1)[0]
        return float(slope) / framing.MCIDS_SAMPLES


def section_llr(samples, start, fingers, first_block, blocks, rate, chip_samples=1,
                tracker=None):
    """LLRs (before descrambling) and symbol noise variance of a run of blocks."""
    q = despread(samples, start, fingers, first_block, blocks, chip_samples)
    if tracker is not None:
        q = tracker.correct(q)
    v, noise_var_v = remove_pilots(q)
    symbols = ccdm_inverse(v, rate)
    noise_var = symbol_noise_var(noise_var_v, rate)
    return soft_demap(symbols, rate.bits_per_symbol, noise_var), noise_var


def hard_bits(llr):
    return (np.asarray(llr) < 0).astype(np.uint8)


# ------------------------------------------------------------------------------
# Frame decoding
# ------------------------------------------------------------------------------
def receive(samples, start, fingers, chip_samples=1, known_header=None, tracker=None):
    """Decode the header and payload sections of one frame.

    known_header, a (rate, mhr_len, payload_len) tuple, sizes the sections in
    place of the decoded PHY header. The decoded header is reported either
    way. A PilotTracker, when given, corrects every MCIDS block in air order.
    """
    fingers = list(fingers)

    # PHY header
    header_llr, _ = section_llr(samples, start, fingers, 0, 1, HEADER_RATE, chip_samples,
                                tracker)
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
    llr, _ = section_llr(samples, start, fingers, 1, n_header - 1, HEADER_RATE, chip_samples,
                         tracker)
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
                                 chip_samples, tracker)
    llr = llr * (1.0 - 2.0 * scrambler[offset:offset + len(llr)])
    bits = hard_bits(llr)
    payload = framing.bits_to_octets(bits[:8 * payload_len])
    received_crc = framing.bits_to_octets(bits[8 * payload_len:8 * payload_len + 32])
    result.payload = payload
    result.crc_ok = received_crc == framing.crc32_octets(payload)
    result.payload_llr = llr
    result.noise_var = noise_var
    return result


# ------------------------------------------------------------------------------
# Acquisition and channel estimate
# ------------------------------------------------------------------------------
@dataclasses.dataclass
class Acquisition:
    samples: np.ndarray
    peak: int
    sfd_pair: int
    sfd_reference: int
    carrier_step: float
    estimate_start: int
    estimate: np.ndarray
    fingers: list
    drift: float = 0.0


def golay_correlations(samples):
    """C_a[n] and C_b[n], one sample per chip, at every sample offset n."""
    samples = np.asarray(samples, dtype=np.complex128)
    size = 1 << int(np.ceil(np.log2(len(samples) + 2 * GOLAY_LENGTH)))
    spectrum = np.fft.fft(samples, size)
    correlations = []
    for code in golay_pair():
        template = np.zeros(size)
        template[:CHIP_STEP * GOLAY_LENGTH:CHIP_STEP] = code
        correlation = np.fft.ifft(spectrum * np.conj(np.fft.fft(template)))
        correlations.append(correlation[:len(samples)])
    return correlations


def _sfd_search(values):
    """First SFD pair, from pair-to-pair products, so any carrier offset passes."""
    steps = values[1:] * np.conj(values[:-1])
    signs = (1,) + SFD_SIGNS
    expected = np.array([1] * (ESTIMATE_PAIRS - 1)
                        + [signs[j] * signs[j + 1] for j in range(SFD_PAIRS)])
    first = ESTIMATE_PAIRS + 2
    scores = [abs(expected @ steps[k - ESTIMATE_PAIRS:k + SFD_PAIRS - 1])
              for k in range(first, len(values) - SFD_PAIRS + 1)]
    if not scores:
        return None
    return first + int(np.argmax(scores))


def _carrier_step(corr_a, corr_b, starts, sfd_pair, n_rep):
    """Carrier phase step per sample from the preamble and SFD pairs.

    The pair-to-pair step wraps beyond half a cycle per pair, about 30 ppm
    at the highest carrier, so it is unwrapped to the cycle nearest twice
    the a-to-b step over half a pair. A straight-line fit of the residual
    phases then refines it.
    """
    first = max(0, sfd_pair - CARRIER_PAIRS)
    pairs = np.arange(first, sfd_pair + SFD_PAIRS)
    signs = np.array([1 if k < sfd_pair else SFD_SIGNS[k - sfd_pair] for k in pairs])
    alternation = np.where((pairs - sfd_pair + n_rep) % 2 == 0, 1, -1)
    a_values = signs * corr_a[starts[pairs]]
    b_values = signs * alternation * corr_b[starts[pairs] + SEGMENT_SAMPLES]
    values = a_values + b_values

    half = float(np.angle(np.sum(b_values * np.conj(a_values))))
    fine = float(np.angle(np.sum(values[1:] * np.conj(values[:-1]))))
    coarse = fine + 2.0 * np.pi * round((2.0 * half - fine) / (2.0 * np.pi))

    index = pairs - pairs[0]
    residual = np.angle(values * np.exp(-1j * coarse * index))
    residual = residual - residual[0]
    residual = np.angle(np.exp(1j * residual))
    weights = np.abs(values) ** 2
    centred = index - np.average(index, weights=weights)
    slope = float(np.sum(weights * centred * residual) / np.sum(weights * centred ** 2))
    return (coarse + slope) / framing.PAIR_SAMPLES


def acquire(samples, n_rep=framing.MIN_N_REP, finger_count=FINGER_COUNT):
    """Pair timing, SFD, carrier offset, estimate and fingers of one frame.

    The estimate is taken over ESTIMATE_PAIRS pairs that end one pair
    before the SFD, so that both neighbours are positive preamble pairs.
    Returns None when no SFD is found.
    """
    samples = np.asarray(samples, dtype=np.complex128)
    pair = framing.PAIR_SAMPLES
    usable = len(samples) - pair
    pairs = usable // pair
    if pairs < ESTIMATE_PAIRS + 2 + SFD_PAIRS:
        return None

    # Pair timing from the summed energy of both correlations
    corr_a, corr_b = golay_correlations(samples)
    energy = (np.abs(corr_a[:pairs * pair]) ** 2
              + np.abs(corr_b[SEGMENT_SAMPLES:SEGMENT_SAMPLES + pairs * pair]) ** 2)
    peak = int(np.argmax(energy.reshape(pairs, pair).sum(axis=0)))
    starts = peak + pair * np.arange(pairs)
    sfd_pair = _sfd_search(corr_a[starts])
    if sfd_pair is None:
        return None

    # Carrier offset removed before the estimate
    step = _carrier_step(corr_a, corr_b, starts, sfd_pair, n_rep)
    samples = samples * np.exp(-1j * step * np.arange(len(samples)))
    corr_a, corr_b = golay_correlations(samples)

    # Estimate, peak at PEAK_BIN, in DAC units per chip
    first = sfd_pair - ESTIMATE_PAIRS - 1
    estimate = np.zeros(ESTIMATE_BINS, dtype=np.complex128)
    for k in range(first, first + ESTIMATE_PAIRS):
        base = starts[k] - PEAK_BIN
        alternation = 1 if (k - sfd_pair + n_rep) % 2 == 0 else -1
        estimate += (corr_a[base:base + ESTIMATE_BINS] + alternation
                     * corr_b[base + SEGMENT_SAMPLES:base + SEGMENT_SAMPLES + ESTIMATE_BINS])
    estimate /= ESTIMATE_PAIRS * 2 * GOLAY_LENGTH * PREAMBLE_AMPLITUDE

    strongest = np.argsort(np.abs(estimate))[::-1][:finger_count]
    fingers = [Finger(int(b) - PEAK_BIN, complex(estimate[b])) for b in sorted(strongest)]
    return Acquisition(samples=samples, peak=peak, sfd_pair=sfd_pair,
                       sfd_reference=int(starts[sfd_pair] + SFD_PAIRS * pair),
                       carrier_step=step, estimate_start=int(starts[first] - PEAK_BIN),
                       estimate=estimate, fingers=fingers)


# ------------------------------------------------------------------------------
# Sampling drift
# ------------------------------------------------------------------------------
def _resample_table():
    """Kaiser-windowed sinc, one row of taps per fractional phase."""
    taps = np.arange(1 - RESAMPLE_TAPS // 2, RESAMPLE_TAPS // 2 + 1)
    offsets = (np.arange(RESAMPLE_PHASES + 1) / RESAMPLE_PHASES)[:, None] - taps[None, :]
    inside = np.clip(1.0 - (offsets / (RESAMPLE_TAPS / 2.0)) ** 2, 0.0, None)
    return np.sinc(offsets) * np.i0(RESAMPLE_BETA * np.sqrt(inside)) / np.i0(RESAMPLE_BETA)


RESAMPLE_TABLE = _resample_table()


def resample(samples, drift, chunk=65536):
    """Samples at positions n (1 + drift) of the record, by band-limited interpolation.

    A drift of d means that the transmitter's sample n arrives at receive
    sample n (1 + d), so the output is on the transmitter's sample grid.
    The fraction is rounded to 1/RESAMPLE_PHASES sample.
    """
    samples = np.asarray(samples, dtype=np.complex128)
    count = int((len(samples) - 1) / (1.0 + drift))
    taps = np.arange(1 - RESAMPLE_TAPS // 2, RESAMPLE_TAPS // 2 + 1)
    padded = np.concatenate([np.zeros(RESAMPLE_TAPS), samples, np.zeros(RESAMPLE_TAPS)])
    out = np.empty(count, dtype=np.complex128)
    for first in range(0, count, chunk):
        positions = np.arange(first, min(first + chunk, count)) * (1.0 + drift)
        base = np.floor(positions).astype(np.int64)
        phase = np.rint((positions - base) * RESAMPLE_PHASES).astype(np.int64)
        gathered = padded[base[:, None] + taps[None, :] + RESAMPLE_TAPS]
        out[first:first + len(positions)] = np.einsum("ij,ij->i", gathered,
                                                      RESAMPLE_TABLE[phase])
    return out


def _decode(samples, n_rep, known_header, chip_samples, pilot_positions=PILOT_POSITIONS):
    acquisition = acquire(samples, n_rep)
    if acquisition is None:
        return None, None, None
    tracker = PilotTracker(positions=pilot_positions)
    result = receive(acquisition.samples, acquisition.sfd_reference, acquisition.fingers,
                     chip_samples=chip_samples, known_header=known_header, tracker=tracker)
    return result, acquisition, tracker


def receive_frame(samples, n_rep=framing.MIN_N_REP, known_header=None, chip_samples=1,
                  carrier_ratio=None, pilot_positions=PILOT_POSITIONS):
    """Acquire and decode one frame from received samples.

    With carrier_ratio (carrier over 998.4 MHz) the sampling drift is taken
    as -f / carrier_ratio from the carrier offset f in cycles per sample,
    which holds when both devices derive carrier and sample clock from one
    reference. The record is then resampled onto the transmitter's grid
    and decoded. The carrier is measured first on the preamble, and once
    more with the pilot loop's residual over the whole frame, and the frame
    is decoded again when that moves its end by more than DRIFT_REDO_SAMPLES.

    pilot_positions names the pilots that the phase loop and the amplitude
    follow.

    Returns (RxResult, Acquisition), or (None, None) when no SFD is found.
    """
    samples = np.asarray(samples, dtype=np.complex128)
    if carrier_ratio is None:
        result, acquisition, _ = _decode(samples, n_rep, known_header, chip_samples,
                                         pilot_positions)
        return result, acquisition

    first = acquire(samples, n_rep)
    if first is None:
        return None, None
    step = first.carrier_step
    ramp = np.arange(len(samples))
    drift = None
    for _ in range(2):
        new_drift = -step / (2.0 * np.pi * carrier_ratio)
        if drift is not None and abs(new_drift - drift) * len(samples) < DRIFT_REDO_SAMPLES:
            break
        drift = new_drift
        aligned = resample(samples * np.exp(-1j * step * ramp), drift)
        result, acquisition, tracker = _decode(aligned, n_rep, known_header, chip_samples,
                                               pilot_positions)
        if acquisition is None:
            return None, None
        acquisition.drift = drift
        acquisition.carrier_step = step + acquisition.carrier_step
        residual = tracker.residual_step()
        if residual is None:
            break
        step = acquisition.carrier_step + residual
    return result, acquisition


# ------------------------------------------------------------------------------
# STS receiver
# ------------------------------------------------------------------------------
STS_LAGS = np.arange(-56, 8)
STS_FRACTION = 64
STS_FRACTION_LIMIT = 32
STS_DIFF_LIMIT = 2047
STS_FP_LIMIT = 56
STS_QUALITY_LIMIT = 255
STS_THRESH_RESET = 128
STS_FLOOR_RESET = 4
STS_TOL_RESET = 32
STS_MIN_QUAL_RESET = 32
STS_ALIGN = -32
STS_ENERGY_PAIRS = 2079
STS_MASK_BITS = 4
TIME_MOD = 1 << 40


@dataclasses.dataclass
class StsResult:
    correlation: np.ndarray
    power: np.ndarray
    energy: float
    first_lag: int = None
    peak_lag: int = None
    fraction: int = 0
    quality: int = 0

    @property
    def found(self):
        return self.first_lag is not None

    @property
    def offset(self):
        """STS first path in samples after the SFD index, None when no lag passed."""
        return None if self.peak_lag is None else self.peak_lag + self.fraction / STS_FRACTION


@dataclasses.dataclass
class StsCheck:
    time: int
    diff: int
    quality: int
    fail: bool
    reasons: list


def sts_chip_indices(sfd_index, n_seg, chips_per_segment):
    """Sample index of every STS chip's first sample at lag zero, in chip order."""
    chip = np.arange(chips_per_segment)
    starts = (sfd_index + framing.STS_GAP_SAMPLES
              + framing.STS_SEGMENT_SAMPLES * np.arange(n_seg))
    return (starts[:, None] + CHIP_STEP * chip[None, :]).reshape(-1)


def sts_segments(n_seg, mask=None):
    """Segments of a frame that a segment mask (bit s = segment s) enables."""
    if mask is None:
        return np.arange(n_seg)
    if not 0 <= mask < 1 << STS_MASK_BITS:
        raise ValueError(f"segment mask {mask} is not {STS_MASK_BITS} bits")
    return np.array([s for s in range(n_seg) if (mask >> s) & 1], dtype=np.int64)


def sts_energy(samples, sfd_index, n_seg, mask=None):
    """E = max(E_0, E_1) over every pair start that a lag reads.

    E_p sums |q[m]|^2 over the pair starts m = x_s - 56 + p + 2 k, k = 0 to
    2078, of every segment of the mask, so that the empty-lag power of any
    lag is part of E_(t mod 2), whatever the signal.
    """
    starts = (sfd_index + framing.STS_GAP_SAMPLES
              + framing.STS_SEGMENT_SAMPLES * sts_segments(n_seg, mask) + STS_LAGS[0])
    sums = []
    for parity in (0, 1):
        index = (starts[:, None] + parity + CHIP_STEP * np.arange(STS_ENERGY_PAIRS)[None, :])
        pairs = _take(samples, index.reshape(-1)) + _take(samples, index.reshape(-1) + 1)
        sums.append(float(np.sum(pairs.real ** 2 + pairs.imag ** 2)))
    return max(sums)


def sts_correlate(samples, sfd_index, chips, n_seg, mask=None):
    """A[t] over the lag window and the energy E, coherent over the masked segments.

    q[m] = r[m] + r[m + 1] is the chip-pair sum and A[t] the sum of c q[x + t]
    over the chips. chips hold every segment of the frame, and mask (bit s
    = segment s, all segments when None) selects those that A and E sum.
    Integer samples give exact integers.
    """
    samples = np.asarray(samples, dtype=np.complex128)
    chips = np.asarray(chips)
    chip_count = len(chips) // n_seg
    index = sts_chip_indices(sfd_index, n_seg, chip_count).reshape(n_seg, chip_count)
    segments = sts_segments(n_seg, mask)
    index = index[segments].reshape(-1)
    chips = chips.reshape(n_seg, chip_count)[segments].reshape(-1)
    correlation = np.zeros(len(STS_LAGS), dtype=np.complex128)
    for position, lag in enumerate(STS_LAGS):
        pairs = _take(samples, index + lag) + _take(samples, index + lag + 1)
        correlation[position] = pairs @ chips
    return correlation, sts_energy(samples, sfd_index, n_seg, mask)


def sts_magnitude(correlation):
    """M = max(|I|, |Q|) + floor(3 min(|I|, |Q|) / 8)."""
    rails = np.abs(np.stack([correlation.real, correlation.imag]))
    return rails.max(axis=0) + np.floor(3.0 * rails.min(axis=0) / 8.0)


def sts_log2(value):
    """L(x) = 8 e + f, e the leading one's position and f the three bits below it."""
    value = max(int(value), 1)
    e = value.bit_length() - 1
    return 8 * e + (8 * value >> e) - 8


def sts_first_path(correlation, energy, thresh=STS_THRESH_RESET, floor=STS_FLOOR_RESET):
    """First lag over both thresholds, its local maximum, fraction and quality.

    thresh is STS_THRESH (1/8 steps over the energy) and floor STS_FLOOR
    (a lag must reach the largest power shifted right by floor).
    """
    power = correlation.real ** 2 + correlation.imag ** 2
    energy = max(float(energy), 1.0)
    result = StsResult(correlation=correlation, power=power, energy=energy)
    over = (8.0 * power > thresh * energy) & (power >= np.floor(power.max() / 2 ** floor))
    if not over.any():
        return result

    first = int(np.argmax(over))
    last = len(power) - 2
    peak = first
    while peak < last and power[peak] < power[peak + 1]:
        peak += 1
    peak = min(peak, last)
    result.first_lag = int(STS_LAGS[first])
    result.peak_lag = int(STS_LAGS[peak])
    result.quality = int(np.clip(sts_log2(power[peak]) - sts_log2(energy), 0, STS_QUALITY_LIMIT))

    # three-point fit of the triangle, nearest 1/64 sample
    m = sts_magnitude(correlation)
    if peak > 0:
        u = m[peak + 1] - m[peak - 1]
        w = m[peak] - min(m[peak - 1], m[peak + 1])
        if w > 0:
            size = min(STS_FRACTION_LIMIT, int((32 * abs(u) + np.floor(w / 2)) // w))
            result.fraction = int(np.sign(u)) * size
    return result


def sts_drift_k(n_seg, mask=None):
    """K of the drift correction, twice the mean chip offset of the masked segments.

    The mean lies 1024 + 2047.5 + 5120 s samples after the SFD reference,
    averaged over the segments s, which gives the table of the STS unit
    description for every segment set that a frame uses.
    """
    segments = sts_segments(n_seg, mask)
    if len(segments) == 0:
        raise ValueError("no segment in the mask")
    scaled = (2 * (framing.STS_GAP_SAMPLES + 2047) + 1) * len(segments) \
        + 2 * framing.STS_SEGMENT_SAMPLES * int(segments.sum())
    if scaled % len(segments):
        raise ValueError(f"segment set {list(segments)} has no integer K")
    return scaled // len(segments)


def sts_drift_correction(drift, n_seg, mask=None):
    """Path motion in 1/64 sample from the SFD index to the STS chips' mean time.

    drift is tl.drift in 2^-36 sample per sample.
    """
    return (drift * sts_drift_k(n_seg, mask) + (1 << 30)) >> 31


def sts_time(sfd_index, result, drift=0, n_seg=1, antenna_delay=0, mask=None):
    """ts_sts in device-time units (1/64 sample), before the modulo."""
    return (STS_FRACTION * (sfd_index + result.peak_lag) + result.fraction
            - sts_drift_correction(drift, n_seg, mask) + STS_ALIGN - antenna_delay)


def sts_check(result, ts_sts, ts, tol=STS_TOL_RESET, min_quality=STS_MIN_QUAL_RESET,
              ts_valid=True, fp_offset=0, counter_ok=True):
    """STS_DIFF, quality and STS_FAIL by the pass rule."""
    reasons = []
    if not counter_ok:
        reasons.append("counter value not usable")
    if not result.found:
        reasons.append("no lag over the threshold")
    diff = quality = 0
    if counter_ok and result.found:
        raw = int(ts_sts - ts) % TIME_MOD
        if raw >= TIME_MOD // 2:
            raw -= TIME_MOD
        diff = int(np.clip(raw, -STS_DIFF_LIMIT, STS_DIFF_LIMIT))
        quality = result.quality
        if abs(diff) > tol:
            reasons.append(f"|STS_DIFF| {abs(diff)} over {tol}")
        if quality < min_quality:
            reasons.append(f"quality {quality} under {min_quality}")
    if not ts_valid:
        reasons.append("preamble timestamp invalid")
    if fp_offset > STS_FRACTION * STS_FP_LIMIT:
        reasons.append("preamble first path beyond the STS lags")
    return StsCheck(time=ts_sts, diff=diff, quality=quality, fail=bool(reasons), reasons=reasons)
