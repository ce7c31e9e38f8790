# ==============================================================================
# aoa.py : angle of arrival from the two ports' STS lag values
# ==============================================================================

import dataclasses
import math

from .rx_float import STS_LAGS, sts_correlate, sts_first_path

# ------------------------------------------------------------------------------
# Word lengths and constants
# ------------------------------------------------------------------------------
ANGLE_BITS = 16
ANGLE_MOD = 1 << ANGLE_BITS
HALF_TURN = 1 << (ANGLE_BITS - 1)
QUARTER_TURN = 1 << (ANGLE_BITS - 2)
LAG_BITS = 22
CORDIC_BITS = 33
PRESCALE_BITS = 29
SPACING_BITS = 16
SPACING_HALF_WAVE = 0x8000
SINE_SHIFT = 15
SINE_LIMIT = (1 << SINE_SHIFT) - 1
ROOT_RADICAND = 1 << 30
MAGNITUDE_SHIFT = 6
PHASOR_SCALE = 1 << 14
CAL_SUM_BITS = 26
CAL_LOG2N_LIMIT = 8
COHERENCE_SCALE = 6186701
COHERENCE_SHIFT = 30
COHERENCE_LIMIT = 255

# Arctangent table in 2^-16 cycle, typed from the specification
CORDIC_TABLE = (8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1, 1, 0)

# O segments of an AoA frame per N_seg (bit s = segment s)
OTHER_SEGMENTS = {1: 0b0000, 2: 0b0001, 4: 0b0110}


# ------------------------------------------------------------------------------
# Integer helpers
# ------------------------------------------------------------------------------
def signed(value, bits):
    """value modulo 2^bits as a signed number."""
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def fits(value, bits):
    return -(1 << (bits - 1)) <= value < (1 << (bits - 1))


def _check_width(values, bits, what):
    for value in values:
        if not fits(value, bits):
            raise OverflowError(f"{what} {value} does not fit {bits} bits")


# ------------------------------------------------------------------------------
# CORDIC
# ------------------------------------------------------------------------------
def cordic_vector(x, y):
    """Angle of (x, y) in 2^-16 cycle and the final x (magnitude times the gain).

    A negative x starts from the opposite point with a half turn, and each
    iteration turns towards y = 0, clockwise when y >= 0.
    """
    x = int(x)
    y = int(y)
    angle = 0
    if x < 0:
        x, y, angle = -x, -y, -HALF_TURN
    _check_width((x, y), CORDIC_BITS, "CORDIC input")

    for step, entry in enumerate(CORDIC_TABLE):
        dx = y >> step
        dy = x >> step
        if y >= 0:
            x, y, angle = x + dx, y - dy, angle + entry
        else:
            x, y, angle = x - dx, y + dy, angle - entry
        _check_width((x, y), CORDIC_BITS, "CORDIC datapath")
    return signed(angle, ANGLE_BITS), x


def cordic_rotate(angle, scale=PHASOR_SCALE):
    """(scale, 0) turned by angle (2^-16 cycle), times the CORDIC gain."""
    x = scale
    y = 0
    w = signed(int(angle), ANGLE_BITS)
    if w > QUARTER_TURN or w < -QUARTER_TURN:
        x = -scale
        w = signed(w - HALF_TURN, ANGLE_BITS)

    for step, entry in enumerate(CORDIC_TABLE):
        dx = y >> step
        dy = x >> step
        if w >= 0:
            x, y, w = x - dx, y + dy, w - entry
        else:
            x, y, w = x + dx, y - dy, w + entry
    return x, y


# ------------------------------------------------------------------------------
# Phase difference and angle
# ------------------------------------------------------------------------------
def parts(value):
    """(re, im) integers of a complex number or a pair."""
    if isinstance(value, tuple):
        re, im = value
    else:
        re, im = value.real, value.imag
    if re != int(re) or im != int(im):
        raise ValueError(f"lag value {value} is not an integer")
    return int(re), int(im)


def phase_product(port0, port1):
    """z = A_1 conj(A_0), exact."""
    re0, im0 = parts(port0)
    re1, im1 = parts(port1)
    _check_width((re0, im0, re1, im1), LAG_BITS, "lag value")
    return re1 * re0 + im1 * im0, im1 * re0 - re1 * im0


def prescale(z_re, z_im):
    """Arithmetic right shift by k so that both parts lie in [-2^29, 2^29)."""
    k = max(0, max(abs(z_re), abs(z_im)).bit_length() - PRESCALE_BITS)
    return z_re >> k, z_im >> k, k


def raw_pdoa(port0, port1):
    """Phase of port 1 less that of port 0, 2^-16 cycle."""
    z_re, z_im, _ = prescale(*phase_product(port0, port1))
    return cordic_vector(z_re, z_im)[0]


def sine(pdoa, spacing=SPACING_HALF_WAVE):
    """(s15, clip): sin(theta) in Q1.15 from the PDoA and lambda/d in Q2.14."""
    if not 0 <= spacing < 1 << SPACING_BITS:
        raise ValueError(f"SPACING {spacing} is not a 16-bit unsigned value")
    s15 = (pdoa * spacing + (1 << (SINE_SHIFT - 1))) >> SINE_SHIFT
    if s15 > SINE_LIMIT:
        return SINE_LIMIT, True
    if s15 < -SINE_LIMIT:
        return -SINE_LIMIT, True
    return s15, False


def restoring_sqrt(value):
    """floor(sqrt(value)), one result bit per step from the top."""
    if value < 0:
        raise ValueError("negative radicand")
    root = 0
    remainder = 0
    pairs = (value.bit_length() + 1) // 2
    for step in reversed(range(pairs)):
        remainder = (remainder << 2) | ((value >> (2 * step)) & 3)
        trial = (root << 2) | 1
        root <<= 1
        if remainder >= trial:
            remainder -= trial
            root |= 1
    return root


def cosine(s15):
    return restoring_sqrt(ROOT_RADICAND - s15 * s15)


def magnitude(value):
    """(max(|re|, |im|) + floor(3 min(|re|, |im|) / 8)) >> 6."""
    re, im = (abs(part) for part in parts(value))
    return (max(re, im) + 3 * min(re, im) // 8) >> MAGNITUDE_SHIFT


@dataclasses.dataclass
class AoaResult:
    invalid: bool = False
    pdoa: int = 0
    angle: int = 0
    clip: bool = False
    mag0: int = 0
    mag1: int = 0
    raw: int = 0
    prescale: int = 0
    s15: int = 0
    c15: int = 0

    def fields(self):
        """The result fields of mub_aoa_res_s as integers."""
        return dict(invalid=int(self.invalid), pdoa=self.pdoa, angle=self.angle,
                    clip=int(self.clip), mag0=self.mag0, mag1=self.mag1)


def aoa_result(port0, port1, cal_phase=0, spacing=SPACING_HALF_WAVE):
    """Every AoA output of one valid frame from the lag values of port 0 and port 1."""
    z_re, z_im, k = prescale(*phase_product(port0, port1))
    raw = cordic_vector(z_re, z_im)[0]
    pdoa = signed(raw - cal_phase, ANGLE_BITS)
    s15, clip = sine(pdoa, spacing)
    c15 = cosine(s15)
    angle = cordic_vector(c15, s15)[0]
    return AoaResult(pdoa=pdoa, angle=angle, clip=clip, mag0=magnitude(port0),
                     mag1=magnitude(port1), raw=raw, prescale=k, s15=s15, c15=c15)


def frame_result(port0, port1, aoa_frame, n_seg, sts_fail, other_ok, cal_phase=0,
                 spacing=SPACING_HALF_WAVE):
    """AoA fields of an STS frame's result: zero outside AoA frames, invalid when it must be."""
    if not aoa_frame:
        return AoaResult()
    if n_seg == 1 or sts_fail or not other_ok:
        return AoaResult(invalid=True)
    return aoa_result(port0, port1, cal_phase, spacing)


# ------------------------------------------------------------------------------
# Antenna pattern and the other port's check
# ------------------------------------------------------------------------------
def segment_masks(n_seg, aoa_frame):
    """(mask of the R segments, mask of the O segments), bit s = segment s."""
    every = (1 << n_seg) - 1
    if not aoa_frame:
        return every, 0
    other = OTHER_SEGMENTS[n_seg]
    return every & ~other, other


def port_masks(n_seg, aoa_frame, ant_sel):
    """(mask of port 0, mask of port 1) for a frame on port ant_sel."""
    ref, other = segment_masks(n_seg, aoa_frame)
    return (other, ref) if ant_sel else (ref, other)


def segment_ports(n_seg, aoa_frame, ant_sel):
    """Port of every segment of a frame."""
    other = segment_masks(n_seg, aoa_frame)[1]
    return [ant_sel ^ ((other >> s) & 1) for s in range(n_seg)]


def other_ok(correlation_other, energy_other, peak_lag, thresh, first_lag=-56):
    """8 P_O[t_m] > STS_THRESH max(E_O, 1) at the peak lag of instance R.

    Integer lags and energies give exact floats, because P stays under 2^43.
    """
    value = complex(correlation_other[peak_lag - first_lag])
    power = value.real ** 2 + value.imag ** 2
    return bool(8.0 * power > thresh * max(float(energy_other), 1.0))


def lag_values(correlation_ref, correlation_other, peak_lag, ant_sel, first_lag=-56):
    """(A_0[t_m], A_1[t_m]) from the correlations of R and O."""
    ref = correlation_ref[peak_lag - first_lag]
    other = correlation_other[peak_lag - first_lag]
    return (other, ref) if ant_sel else (ref, other)


@dataclasses.dataclass
class LagFields:
    path: bool = False
    port0: tuple = (0, 0)
    port1: tuple = (0, 0)
    other_ok: bool = False


def lag_fields(correlation_ref, correlation_other, energy_other, peak_lag, ant_sel, thresh,
               first_lag=-56):
    """The fields of mub_aoa_lag_s, all zero when no lag of R crossed the threshold."""
    if peak_lag is None:
        return LagFields()
    port0, port1 = lag_values(correlation_ref, correlation_other, peak_lag, ant_sel, first_lag)
    return LagFields(path=True, port0=parts(complex(port0)), port1=parts(complex(port1)),
                     other_ok=other_ok(correlation_other, energy_other, peak_lag, thresh,
                                       first_lag))


def receive_lags(samples, sfd_index, chips, n_seg, ant_sel, aoa_frame, thresh, floor):
    """STS result of instance R and the lag fields of one received STS frame.

    Returns (StsResult, LagFields, (E_R, E_O)) from the correlations of the
    two segment sets of the frame.
    """
    ref_mask, other_mask = segment_masks(n_seg, aoa_frame)
    ref, ref_energy = sts_correlate(samples, sfd_index, chips, n_seg, ref_mask)
    other, other_energy = sts_correlate(samples, sfd_index, chips, n_seg, other_mask)
    result = sts_first_path(ref, ref_energy, thresh, floor)
    fields = lag_fields(ref, other, other_energy, result.peak_lag, ant_sel, thresh,
                        int(STS_LAGS[0]))
    return result, fields, (ref_energy, other_energy)


# ------------------------------------------------------------------------------
# Calibration run
# ------------------------------------------------------------------------------
@dataclasses.dataclass
class Calibration:
    mean: int
    coherence: int
    sum_re: int
    sum_im: int
    magnitude: int


def coherence(x, log2n):
    return min(COHERENCE_LIMIT, (x * COHERENCE_SCALE) >> (log2n + COHERENCE_SHIFT))


def calibrate(raw_values, log2n):
    """MEAN and COHERENCE of a run of 2^n raw PDoA values."""
    log2n = min(int(log2n), CAL_LOG2N_LIMIT)
    raw_values = list(raw_values)
    if len(raw_values) != 1 << log2n:
        raise ValueError(f"{len(raw_values)} values for a run of {1 << log2n}")
    sum_re = sum_im = 0
    for raw in raw_values:
        x, y = cordic_rotate(raw)
        sum_re += x
        sum_im += y
        _check_width((sum_re, sum_im), CAL_SUM_BITS, "calibration sum")
    mean, x = cordic_vector(sum_re, sum_im)
    return Calibration(mean=mean, coherence=coherence(x, log2n), sum_re=sum_re, sum_im=sum_im,
                       magnitude=x)


class CalibrationRun:
    """The run's state as seen from the register and result side.

    start() latches LOG2N (clamped to 8) and LOAD, add() takes the raw PDoA
    of each valid AoA result and returns the Calibration when the run
    completes, after which the run is idle until the next start().
    """

    def __init__(self):
        self.busy = False
        self.done = False
        self.result = None
        self.log2n = 0
        self.load = False
        self.values = []

    def start(self, log2n, load):
        self.busy = True
        self.done = False
        self.log2n = min(int(log2n), CAL_LOG2N_LIMIT)
        self.load = bool(load)
        self.values = []

    def add(self, raw):
        if not self.busy:
            return None
        self.values.append(signed(raw, ANGLE_BITS))
        if len(self.values) < 1 << self.log2n:
            return None
        self.result = calibrate(self.values, self.log2n)
        self.busy = False
        self.done = True
        return self.result


# ------------------------------------------------------------------------------
# Floating-point references
# ------------------------------------------------------------------------------
def angle_units(radians):
    """Radians in 2^-16 cycle, not rounded."""
    return radians * ANGLE_MOD / (2.0 * math.pi)


def geometric_pdoa(theta, spacing_ratio):
    """PDoA in radians of a path from theta for a spacing d / lambda."""
    return 2.0 * math.pi * spacing_ratio * math.sin(theta)


def float_angle(port0, port1, spacing_ratio, cal_radians=0.0):
    """theta in radians from the two lag values with float arithmetic."""
    product = complex(port1) * complex(port0).conjugate()
    pdoa = math.remainder(math.atan2(product.imag, product.real) - cal_radians, 2.0 * math.pi)
    return math.asin(max(-1.0, min(1.0, pdoa / (2.0 * math.pi * spacing_ratio))))
