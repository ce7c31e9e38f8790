# ==============================================================================
# test_aoa.py : angle-of-arrival arithmetic, calibration and two-port channel
# ==============================================================================

import math

import numpy as np
import pytest

from mub_model import aoa, framing
from mub_model.channel import (AoaPath, add_noise, analog_receive, port_taps, switch_ports,
                               switch_schedule, two_port_receive)
from mub_model.rx_float import (STS_LAGS, Finger, sts_correlate, sts_drift_k, sts_energy,
                                sts_first_path, sts_segments)
from mub_model.tx import transmit_sts

KEY = bytes.fromhex("000102030405060708090a0b0c0d0e0f")
HALF_WAVE = 0.5
RECORD_LEAD = 64

# ------------------------------------------------------------------------------
# Error bounds in 2^-16 cycle
# ------------------------------------------------------------------------------
# The vectoring CORDIC errs by the rounding of its table, the residual angle
# after the last iteration, and the floor of its shifts. Each shift loses
# less than one unit on each rail, the later iterations grow that by at most
# the gain G, and the final vector is G times the input, so the floors move
# the angle by less than 16 sqrt(2) / r radians for an input of magnitude r.
EXACT_TABLE = [aoa.angle_units(math.atan(2.0 ** -i)) for i in range(16)]
TABLE_ERROR = sum(abs(t - e) for t, e in zip(aoa.CORDIC_TABLE, EXACT_TABLE))
RESIDUAL = EXACT_TABLE[-1]


def vector_bound(magnitude):
    return TABLE_ERROR + RESIDUAL + aoa.angle_units(16.0 * math.sqrt(2.0) / magnitude)


# The rotation starts from 2^14 and ends G times larger, so its floors move
# the phasor by under 16 sqrt(2) G, an angle of 16 sqrt(2) / 2^14 and the
# same fraction of its length.
ROTATION_BOUND = vector_bound(2 ** 14)
PHASOR_LENGTH_ERROR = 16.0 * math.sqrt(2.0) / 2 ** 14


def raw_bound(port0, port1, rounding=0.0):
    """Bound on raw for lag values that may each be off by rounding per rail."""
    z_re, z_im, _ = aoa.prescale(*aoa.phase_product(port0, port1))
    moved = sum(rounding * math.sqrt(2.0) / abs(complex(v)) for v in (port0, port1))
    return vector_bound(math.hypot(z_re, z_im)) + aoa.angle_units(moved)


def angle_bound(theta, raw_error, spacing=aoa.SPACING_HALF_WAVE):
    """Bound on the reported angle from a bound on the PDoA.

    The PDoA error passes through the spacing and the rounding of s15 (half
    a unit) and turns into an angle through 1 / cos(theta). The floor of
    c15 (under one unit) and the angle CORDIC on a vector of 2^15 cos(theta)
    add their own errors.
    """
    sine_units = raw_error * spacing / 2 ** 15 + 0.5
    from_sine = aoa.angle_units(sine_units / 2 ** 15 / math.cos(theta))
    from_cosine = aoa.angle_units(abs(math.sin(theta)) / 2 ** 15)
    return from_sine + from_cosine + vector_bound(2 ** 15 * math.cos(theta))


def pdoa_sigma(port0, port1, noise_var, pairs):
    """Standard deviation of the PDoA in radians for lags of that many pair sums.

    Each lag carries complex noise of variance 2 pairs noise_var, half of it
    across the lag's phasor.
    """
    variance = 2 * pairs * noise_var
    return math.sqrt(variance / (2 * abs(port0) ** 2) + variance / (2 * abs(port1) ** 2))


def angle_sigma(sigma_pdoa, theta):
    return aoa.angle_units(sigma_pdoa / (2 * math.pi * HALF_WAVE * math.cos(theta)))


def cycle_error(value, expected):
    return (value - expected + aoa.HALF_TURN) % aoa.ANGLE_MOD - aoa.HALF_TURN


def lag_pair(phase0, phase1, magnitude=2.0 ** 20):
    return (complex(round(magnitude * math.cos(phase0)), round(magnitude * math.sin(phase0))),
            complex(round(magnitude * math.cos(phase1)), round(magnitude * math.sin(phase1))))


# ------------------------------------------------------------------------------
# Hand-worked values
# ------------------------------------------------------------------------------
def test_table_is_the_rounded_arctangent():
    assert list(aoa.CORDIC_TABLE) == [round(e) for e in EXACT_TABLE]


def test_vectoring_cordic_hand_trace():
    # (2^20, 0) worked through the 16 iterations on paper: the turns end on
    # an angle of zero, with x grown by the gain and the floors of the shifts
    assert aoa.cordic_vector(1 << 20, 0) == (0, 1726756)
    # a negative x starts from the half turn, so the angle ends there
    assert aoa.cordic_vector(-(1 << 20), 0) == (-32768, 1726756)


def test_rotation_cordic_hand_trace():
    # (2^14, 0) turned by zero, worked on paper: y settles at 1 after the floors
    assert aoa.cordic_rotate(0) == (26982, 1)
    # past a quarter turn the start is (-2^14, 0) with the angle less a half
    # turn, which for a half turn is the same path mirrored
    assert aoa.cordic_rotate(-32768) == (-26984, 0)
    # a quarter turn is still inside the start from (2^14, 0)
    assert aoa.cordic_rotate(16384) == (-3, 26980)


def test_zero_vector_follows_the_iterations():
    # y = 0 takes the y >= 0 branch in every iteration
    assert aoa.cordic_vector(0, 0) == (sum(aoa.CORDIC_TABLE), 0)


def test_phase_product_and_prescale():
    assert aoa.phase_product(3 + 4j, 1 + 2j) == (11, 2)
    assert aoa.phase_product((3, 4), (-4, 3)) == (0, 25)
    assert aoa.prescale((1 << 29) - 1, 5) == ((1 << 29) - 1, 5, 0)
    assert aoa.prescale(1 << 29, -3) == (1 << 28, -2, 1)
    # the largest product: each part shifted into [-2^29, 2^29)
    top = (1 << 21) - 1
    z_re, z_im = aoa.phase_product((-top - 1, -top - 1), (top, top))
    assert z_re == -2 * top * (top + 1)
    scaled = aoa.prescale(z_re, z_im)
    assert scaled[2] == 14 and -(1 << 29) <= scaled[0] < 1 << 29


def test_half_turn_after_prescale_fits_the_datapath():
    # -(2^31 - 1) shifts by 2 to -2^29, whose negation at the half-turn start
    # must not wrap
    z_re, z_im, k = aoa.prescale(-(1 << 31) + 1, 0)
    assert (z_re, z_im, k) == (-(1 << 29), 0, 2)
    angle, _ = aoa.cordic_vector(z_re, z_im)
    assert abs(cycle_error(angle, -32768)) <= vector_bound(1 << 29)


def test_sine_rounding_and_limits():
    assert aoa.sine(1, 0x8000) == (1, False)
    assert aoa.sine(-1, 0x8000) == (-1, False)
    # exactly half a unit rounds up, for either sign
    assert aoa.sine(1, 0x4000) == (1, False)
    assert aoa.sine(-1, 0x4000) == (0, False)
    assert aoa.sine(3, 0x2AAB) == (1, False)
    assert aoa.sine(32767, 0x8000) == (32767, False)
    # -32768 at half-wave spacing reaches -32768, one past the limit
    assert aoa.sine(-32768, 0x8000) == (-32767, True)
    assert aoa.sine(20000, 0xFFFF) == (32767, True)
    assert aoa.sine(-20000, 0xFFFF) == (-32767, True)
    assert aoa.sine(16384, 0xC000) == (24576, False)


def test_square_root():
    assert aoa.cosine(0) == 32768
    assert aoa.cosine(32767) == 255
    assert aoa.cosine(-32767) == 255
    assert aoa.cosine(16384) == 28377
    for value in range(-32767, 32768, 5):
        radicand = aoa.ROOT_RADICAND - value * value
        assert aoa.restoring_sqrt(radicand) == math.isqrt(radicand)
    for value in (0, 1, 2, 3, 4, 15, 16, 17, (1 << 30) - 1, 1 << 30):
        assert aoa.restoring_sqrt(value) == math.isqrt(value)


def test_magnitudes():
    assert aoa.magnitude((-640, 256)) == 11
    assert aoa.magnitude((63, 0)) == 0
    assert aoa.magnitude((64, 0)) == 1
    assert aoa.magnitude(complex(-(1 << 21), -(1 << 21))) == ((1 << 21) + 3 * (1 << 18)) >> 6


def test_ranges_stated_by_the_specification():
    # the largest correlator value, 254 x 8,192 per rail, gives M = 2,861,056
    top = 254 * 8192
    assert (top + 3 * top // 8) == 2861056 and aoa.magnitude((top, -top)) == 2861056 >> 6
    # sums of 256 phasors stay within 256 x 26,985, and X C stays under 2^48
    largest = aoa.calibrate([0] * 256, 8)
    assert abs(largest.sum_re) <= 6908160 and largest.magnitude * aoa.COHERENCE_SCALE < 2 ** 48
    assert aoa.fits(6908160, aoa.CAL_SUM_BITS)
    # c15 runs from 255 to 32,768
    assert aoa.cosine(0) == 32768 and aoa.cosine(aoa.SINE_LIMIT) == 255


def test_coherence_formula():
    # C = round(2^24 / G2) with G2 the product of (1 + 2^-2i)
    gain_squared = math.prod(1.0 + 2.0 ** (-2 * i) for i in range(16))
    assert aoa.COHERENCE_SCALE == round(2 ** 24 / gain_squared)
    assert aoa.coherence(1 << 14, 0) == 94
    assert aoa.coherence(1 << 30, 0) == 255
    assert aoa.coherence(0, 8) == 0


# ------------------------------------------------------------------------------
# CORDIC accuracy
# ------------------------------------------------------------------------------
def test_vectoring_error_bound():
    rng = np.random.default_rng(11)
    for radius in (2.0 ** 29 - 1, 2.0 ** 28, 2.0 ** 24, 2.0 ** 18):
        for phase in rng.uniform(-math.pi, math.pi, 300):
            x = int(radius * math.cos(phase))
            y = int(radius * math.sin(phase))
            angle, _ = aoa.cordic_vector(x, y)
            error = cycle_error(angle, aoa.angle_units(math.atan2(y, x)))
            assert abs(error) <= vector_bound(math.hypot(x, y)), (x, y)


def test_phasor_parts_fit_sixteen_bits():
    largest = max(max(abs(part) for part in aoa.cordic_rotate(raw))
                  for raw in range(-32768, 32768))
    assert largest <= 26985


def test_rotation_phasor():
    # every phasor is 2^14 G at the given angle, within the rounding of the
    # table and the floors of the shifts
    gain = math.sqrt(math.prod(1.0 + 2.0 ** (-2 * i) for i in range(16)))
    worst = 0.0
    for raw in range(-32768, 32768, 37):
        x, y = aoa.cordic_rotate(raw)
        assert aoa.fits(x, 17) and aoa.fits(y, 17)
        angle = cycle_error(aoa.angle_units(math.atan2(y, x)), raw)
        assert abs(angle) <= ROTATION_BOUND
        worst = max(worst, abs(math.hypot(x, y) / (2 ** 14 * gain) - 1.0))
    assert worst < PHASOR_LENGTH_ERROR


def test_angle_of_every_sine():
    for s15 in range(-32767, 32768, 3):
        theta = math.asin(s15 / 2 ** 15)
        angle, _ = aoa.cordic_vector(aoa.cosine(s15), s15)
        assert -16302 <= angle <= 16302
        assert abs(angle - aoa.angle_units(theta)) <= angle_bound(theta, 0.0) - aoa.angle_units(
            0.5 / 2 ** 15 / math.cos(theta))


# ------------------------------------------------------------------------------
# Angles, wrap and clip
# ------------------------------------------------------------------------------
@pytest.mark.parametrize("degrees", [-60, -45, -30, -10, 0, 10, 30, 45, 60])
def test_known_angles(degrees):
    theta = math.radians(degrees)
    pdoa = aoa.geometric_pdoa(theta, HALF_WAVE)
    for base in (0.3, 2.9, -1.7):
        port0, port1 = lag_pair(base, base + pdoa)
        result = aoa.aoa_result(port0, port1)
        assert not result.clip and not result.invalid
        bound = raw_bound(port0, port1, rounding=0.5)
        assert abs(cycle_error(result.raw, aoa.angle_units(pdoa))) <= bound
        assert result.pdoa == result.raw
        assert abs(result.angle - aoa.angle_units(theta)) <= angle_bound(theta, bound)
        assert result.mag0 == aoa.magnitude(port0) and result.mag1 == aoa.magnitude(port1)


def test_other_spacing():
    # lambda / d = 3 (0xC000): the same angle gives a third of the PDoA
    theta = math.radians(40)
    pdoa = aoa.geometric_pdoa(theta, 1.0 / 3.0)
    port0, port1 = lag_pair(1.0, 1.0 + pdoa)
    result = aoa.aoa_result(port0, port1, spacing=0xC000)
    bound = angle_bound(theta, raw_bound(port0, port1, rounding=0.5), 0xC000)
    assert abs(result.angle - aoa.angle_units(theta)) <= bound


def test_wrap_at_half_a_cycle():
    # a PDoA just under +1/2 cycle, and a calibration of -0.01 cycle, which
    # takes it past +1/2 and so to the negative side
    port0, port1 = lag_pair(0.0, math.pi * (1 - 2.0 ** -10))
    result = aoa.aoa_result(port0, port1, cal_phase=-655, spacing=0x4000)
    assert 32700 < result.raw < 32768
    assert result.pdoa == result.raw + 655 - 65536
    assert result.pdoa < -32000 and result.s15 < 0
    # the same on the negative side
    port0, port1 = lag_pair(0.0, -math.pi * (1 - 2.0 ** -10))
    result = aoa.aoa_result(port0, port1, cal_phase=655, spacing=0x4000)
    assert -32768 <= result.raw < -32700
    assert result.pdoa == result.raw - 655 + 65536 and result.s15 > 0


def test_opposite_phases_take_the_half_turn():
    port0, port1 = lag_pair(0.4, 0.4 + math.pi)
    result = aoa.aoa_result(port0, port1, spacing=0x4000)
    assert abs(cycle_error(result.raw, -32768)) <= raw_bound(port0, port1, rounding=0.5)


def test_clip():
    # 0.4 cycle at lambda / d = 3 is sin(theta) = 1.2
    port0, port1 = lag_pair(0.0, 0.8 * math.pi)
    result = aoa.aoa_result(port0, port1, spacing=0xC000)
    assert result.clip and result.s15 == 32767 and result.c15 == 255
    assert 16300 <= result.angle <= 16384
    result = aoa.aoa_result(port1, port0, spacing=0xC000)
    assert result.clip and result.s15 == -32767 and -16384 <= result.angle <= -16300
    # the same PDoA at half-wave spacing stays inside
    assert not aoa.aoa_result(port0, port1).clip


def test_frame_result_zeroes_and_invalid():
    port0, port1 = lag_pair(0.0, 1.0)
    assert aoa.frame_result(port0, port1, False, 4, False, True).fields() == dict(
        invalid=0, pdoa=0, angle=0, clip=0, mag0=0, mag1=0)
    for n_seg, fail, ok in ((1, False, True), (4, True, True), (2, False, False)):
        fields = aoa.frame_result(port0, port1, True, n_seg, fail, ok).fields()
        assert fields == dict(invalid=1, pdoa=0, angle=0, clip=0, mag0=0, mag1=0)
    valid = aoa.frame_result(port0, port1, True, 2, False, True)
    assert not valid.invalid and valid.fields() == aoa.aoa_result(port0, port1).fields()


def test_calibration_subtracts_the_phase():
    port0, port1 = lag_pair(0.0, 0.9)
    raw = aoa.aoa_result(port0, port1).raw
    for phase in (0, raw, -raw, 12345, -32768):
        assert aoa.aoa_result(port0, port1, cal_phase=phase).pdoa == aoa.signed(raw - phase, 16)
    assert aoa.aoa_result(port0, port1, cal_phase=raw).angle == 0


# ------------------------------------------------------------------------------
# Calibration run
# ------------------------------------------------------------------------------
def test_calibration_of_a_known_offset():
    # Each phasor errs by ROTATION_BOUND in angle and PHASOR_LENGTH_ERROR in
    # length, which moves the mean by at most their sum over the resultant
    # length R. The mean's own CORDIC adds its bound, and COHERENCE is 256 R
    # to within the length errors, the floor and the limit of 255.
    rng = np.random.default_rng(5)
    offset = 21000
    for log2n in (0, 3, 8):
        raws = [aoa.signed(offset + int(v), 16) for v in rng.normal(0, 2000, 1 << log2n)]
        result = aoa.calibrate(raws, log2n)
        phases = 2 * math.pi * np.array(raws) / 65536
        resultant = math.hypot(np.cos(phases).sum(), np.sin(phases).sum()) / (1 << log2n)
        expected = aoa.angle_units(math.atan2(np.sin(phases).sum(), np.cos(phases).sum()))
        tolerance = ((ROTATION_BOUND + aoa.angle_units(PHASOR_LENGTH_ERROR)) / resultant
                     + vector_bound(math.hypot(result.sum_re, result.sum_im)))
        assert abs(cycle_error(result.mean, expected)) <= tolerance
        spread = 256 * (PHASOR_LENGTH_ERROR + 16.0 * math.sqrt(2.0)
                        / math.hypot(result.sum_re, result.sum_im)) + 1
        assert abs(result.coherence - min(255.0, 256 * resultant)) <= spread
        assert result.coherence < 255 or 256 * resultant > 255 - spread


def test_coherence_of_equal_and_spread_phases():
    equal = aoa.calibrate([-5000] * 16, 4)
    # 256 before the limit, so 255
    assert equal.coherence == 255
    assert abs(cycle_error(equal.mean, -5000)) <= ROTATION_BOUND + vector_bound(2 ** 18)
    spread = aoa.calibrate([round(65536 * k / 256) - 32768 for k in range(256)], 8)
    assert spread.coherence <= 1
    assert abs(spread.sum_re) < 256 and abs(spread.sum_im) < 256
    half = aoa.calibrate([0, 16384], 1)
    assert abs(half.coherence - 256 / math.sqrt(2)) <= 2


def test_calibration_run_states():
    run = aoa.CalibrationRun()
    assert run.add(100) is None and not run.busy and not run.done
    run.start(log2n=12, load=True)
    assert run.log2n == 8 and run.busy and run.load
    run.start(log2n=2, load=False)
    assert run.log2n == 2 and not run.load
    assert [run.add(v) for v in (10, 20, 30)] == [None] * 3 and run.busy
    result = run.add(40)
    assert result == aoa.calibrate([10, 20, 30, 40], 2)
    assert run.done and not run.busy and run.add(50) is None
    run.start(log2n=0, load=True)
    assert not run.done and run.add(-7).mean == aoa.calibrate([-7], 0).mean


# ------------------------------------------------------------------------------
# Segment sets
# ------------------------------------------------------------------------------
def test_segment_pattern():
    assert aoa.segment_masks(1, False) == (0b1, 0)
    assert aoa.segment_masks(2, False) == (0b11, 0)
    assert aoa.segment_masks(4, False) == (0b1111, 0)
    assert aoa.segment_masks(1, True) == (0b1, 0)
    assert aoa.segment_masks(2, True) == (0b10, 0b01)
    assert aoa.segment_masks(4, True) == (0b1001, 0b0110)
    assert aoa.port_masks(4, True, 1) == (0b0110, 0b1001)
    assert aoa.segment_ports(4, True, 1) == [1, 0, 0, 1]
    assert aoa.segment_ports(2, True, 0) == [1, 0]
    for n_seg in (2, 4):
        for ant_sel in (0, 1):
            assert aoa.segment_ports(n_seg, True, ant_sel)[-1] == ant_sel
    # the two sets of four segments share their centroid
    assert sts_segments(4, 0b1001).mean() == sts_segments(4, 0b0110).mean()


def test_drift_k_of_segment_sets():
    assert [sts_drift_k(1), sts_drift_k(2), sts_drift_k(4)] == [6143, 11263, 21503]
    assert sts_drift_k(2, 0b10) == 16383
    assert sts_drift_k(4, 0b1001) == sts_drift_k(4, 0b0110) == 21503
    with pytest.raises(ValueError):
        sts_drift_k(4, 0b1101)
    with pytest.raises(ValueError):
        sts_drift_k(4, 0)


def test_lag_fields():
    correlation_ref = np.arange(64) * (3 + 1j)
    correlation_other = np.arange(64) * (1 - 2j)
    fields = aoa.lag_fields(correlation_ref, correlation_other, 100.0, 4, 1, 128)
    assert fields.path and fields.port1 == (180, 60) and fields.port0 == (60, -120)
    # 8 (60^2 + 120^2) = 144,000 against 128 E_O
    assert fields.other_ok
    assert not aoa.lag_fields(correlation_ref, correlation_other, 1125.0, 4, 1, 128).other_ok
    assert aoa.lag_fields(correlation_ref, correlation_other, 1124.0, 4, 1, 128).other_ok
    assert aoa.lag_fields(correlation_ref, correlation_other, 1.0, None, 0, 128) == \
        aoa.LagFields(False, (0, 0), (0, 0), False)
    # instance O of a frame that is not an AoA frame sums nothing
    assert not aoa.lag_fields(correlation_ref, np.zeros(64), 0.0, 4, 0, 0).other_ok


def test_masked_correlation_and_energy():
    frame = transmit_sts(KEY, 77, 16, 4)
    rng = np.random.default_rng(8)
    count = frame.num_samples + 16
    samples = (np.round(np.concatenate([frame.samples, np.zeros(16)])
                        + rng.normal(0, 6, count)) + 1j * np.round(rng.normal(0, 6, count)))
    sfd = frame.sfd_offset + 1
    singles = [sts_correlate(samples, sfd, frame.chips, 4, 1 << s) for s in range(4)]
    full = sts_correlate(samples, sfd, frame.chips, 4)
    assert np.array_equal(sts_correlate(samples, sfd, frame.chips, 4, 0b1111)[0], full[0])

    def q(m):
        return samples[m] + samples[m + 1]

    for mask in (0b0110, 0b1001, 0b0001, 0b1000):
        correlation, energy = sts_correlate(samples, sfd, frame.chips, 4, mask)
        chosen = [s for s in range(4) if mask >> s & 1]
        assert np.array_equal(correlation, sum(singles[s][0] for s in chosen))
        for lag in (-56, 0, 7):
            total = sum(frame.chips[2048 * s + n] * q(sfd + 1024 + 5120 * s + 2 * n + lag)
                        for s in chosen for n in range(0, 2048))
            assert correlation[lag + 56] == total
        # the parity sums run over the set, and E is the larger of the two sums
        parity = [sum(abs(q(sfd + 1024 + 5120 * s - 56 + p + 2 * k)) ** 2
                      for s in chosen for k in range(2079)) for p in (0, 1)]
        assert energy == max(parity) == sts_energy(samples, sfd, 4, mask)
    zero, energy = sts_correlate(samples, sfd, frame.chips, 4, 0)
    assert not zero.any() and energy == 0


# ------------------------------------------------------------------------------
# Two-port channel
# ------------------------------------------------------------------------------
def test_port_taps_follow_the_geometry():
    theta = math.radians(25)
    path = AoaPath(4.0, 0.5 * np.exp(0.7j), theta)
    tap0, = port_taps([path], 0, 0.5, 8.0, rf_phase=0.2)
    tap1, = port_taps([path], 1, 0.5, 8.0, rf_phase=-0.4)
    # port 1 is reached (d / lambda) sin(theta) / f_c earlier, in samples
    assert tap1.delay == pytest.approx(tap0.delay - 0.5 * math.sin(theta) / 8.0)
    difference = np.angle(tap1.weight * np.conj(tap0.weight))
    expected = math.remainder(2 * math.pi * 0.5 * math.sin(theta) - 0.6, 2 * math.pi)
    assert difference == pytest.approx(expected)


def test_switch_schedule_and_settling():
    n_seg = 4
    frame = transmit_sts(KEY, 12, 16, n_seg)
    samples = np.concatenate([np.zeros(RECORD_LEAD), frame.samples])
    rng = np.random.default_rng(4)
    port0, port1 = (add_noise(port, 10.0, rng)
                    for port in two_port_receive(samples, [AoaPath(2.6, 1.0, 0.3)]))
    sfd = RECORD_LEAD + frame.sfd_offset + 2
    ports = aoa.segment_ports(n_seg, True, 0)
    schedule = switch_schedule(len(port0), sfd, n_seg, 0, ports, latency=40)
    x = [sfd + 1024 + 5120 * s for s in range(n_seg)]
    assert schedule[x[1] - 473] == 0 and schedule[x[1] - 472] == 1
    assert schedule[x[3] - 473] == 1 and schedule[x[3] - 472] == 0
    assert schedule[:x[1] - 472].sum() == 0 and schedule[-1] == 0

    # settled before the first read of each segment: the masked sums equal
    # those of the port alone
    stream = switch_ports(port0, port1, schedule, settle=400)
    for mask, alone in ((0b1001, port0), (0b0110, port1)):
        switched = sts_correlate(stream, sfd, frame.chips, n_seg, mask)
        clean = sts_correlate(alone, sfd, frame.chips, n_seg, mask)
        assert np.array_equal(switched[0], clean[0]) and switched[1] == clean[1]
    # a settling time past the budget reaches the first pairs that the energy reads
    late = switch_ports(port0, port1, schedule, settle=440)
    assert sts_correlate(late, sfd, frame.chips, n_seg, 0b0110)[1] != \
        sts_correlate(port1, sfd, frame.chips, n_seg, 0b0110)[1]


def aoa_frame_record(frame, theta, ant_sel, rf_phases=(0.0, 0.0), delay=3.4, snr_db=None,
                     rng=None, gain=1.0, scale=None):
    """Switched receive stream of one AoA frame and its SFD index."""
    samples = np.concatenate([np.zeros(RECORD_LEAD), frame.samples])
    path = AoaPath(delay, gain * np.exp(1j * rng.uniform(0, 2 * np.pi)), theta)
    port0, port1 = two_port_receive(samples, [path], HALF_WAVE, rf_phases=rf_phases)
    sfd = RECORD_LEAD + frame.sfd_offset + int(math.floor(delay))
    ports = aoa.segment_ports(frame.n_seg, True, ant_sel)
    stream = switch_ports(port0, port1, switch_schedule(len(port0), sfd, frame.n_seg, ant_sel,
                                                        ports, latency=30), settle=200)
    if snr_db is not None:
        stream = add_noise(stream, gain ** 2 * 100.0 / 10.0 ** (snr_db / 10.0), rng)
    if scale is not None:
        stream = np.round(scale * stream.real) + 1j * np.round(scale * stream.imag)
    return stream, sfd


def correlate_ports(stream, sfd, frame, ant_sel):
    ref_mask, other_mask = aoa.segment_masks(frame.n_seg, True)
    ref, ref_energy = sts_correlate(stream, sfd, frame.chips, frame.n_seg, ref_mask)
    other, other_energy = sts_correlate(stream, sfd, frame.chips, frame.n_seg, other_mask)
    result = sts_first_path(ref, ref_energy)
    assert result.found
    return result, other, other_energy, aoa.lag_values(ref, other, result.peak_lag, ant_sel)


def test_receive_lags_of_a_recorded_frame():
    frame = transmit_sts(KEY, 17, 16, 4)
    rng = np.random.default_rng(3)
    stream, sfd = aoa_frame_record(frame, math.radians(20), 1, snr_db=-5.0, rng=rng, scale=3.0)
    result, fields, (ref_energy, other_energy) = aoa.receive_lags(stream, sfd, frame.chips, 4, 1,
                                                                  True, 128, 4)
    expected = correlate_ports(stream, sfd, frame, 1)
    assert result.peak_lag == expected[0].peak_lag and other_energy == expected[2]
    assert fields.path and fields.other_ok
    assert (complex(*fields.port0), complex(*fields.port1)) == expected[3]
    # an ordinary STS frame leaves instance O empty
    _, plain, energies = aoa.receive_lags(stream, sfd, frame.chips, 4, 1, False, 128, 4)
    assert plain.path and not plain.other_ok and energies[1] == 0
    # the wrong chips find no path and give zero fields
    wrong = transmit_sts(KEY, 18, 16, 4).chips
    missed, empty, _ = aoa.receive_lags(stream, sfd, wrong, 4, 1, True, 128, 4)
    assert not missed.found and empty == aoa.LagFields()


# ------------------------------------------------------------------------------
# End to end
# ------------------------------------------------------------------------------
@pytest.mark.parametrize("n_seg", [2, 4])
@pytest.mark.parametrize("ant_sel", [0, 1])
def test_noise_free_angle_from_the_correlations(n_seg, ant_sel):
    # One path of real pulses and real chips gives every lag the phase of
    # the path's gain at its port, so the float angle is exact to rounding.
    # The integer model on the rounded lag values stays within its bound.
    frame = transmit_sts(KEY, 40 + n_seg, 16, n_seg)
    rng = np.random.default_rng(n_seg + 10 * ant_sel)
    for degrees in (-60, -25, 0, 15, 60):
        theta = math.radians(degrees)
        stream, sfd = aoa_frame_record(frame, theta, ant_sel, rf_phases=(0.4, -1.1), rng=rng)
        result, other, other_energy, (port0, port1) = correlate_ports(stream, sfd, frame, ant_sel)
        assert abs(aoa.float_angle(port0, port1, HALF_WAVE, cal_radians=-1.5) - theta) < 1e-9
        assert aoa.other_ok(other, other_energy, result.peak_lag, 128)

        rounded = [complex(round(v.real), round(v.imag)) for v in (port0, port1)]
        cal = round(aoa.angle_units(-1.5))
        fields = aoa.aoa_result(*rounded, cal_phase=cal)
        bound = angle_bound(theta, raw_bound(*rounded, rounding=0.5) + 0.5)
        assert abs(fields.angle - aoa.angle_units(theta)) <= bound


def test_angle_error_against_the_noise():
    # The noise is added at SNR g per sample and the stream then scaled and
    # rounded, whose error adds 1/6 to the complex noise variance.
    n_seg = 4
    frame = transmit_sts(KEY, 91, 16, n_seg)
    rng = np.random.default_rng(2024)
    scale = 3.2
    snr_db = -5.0
    noise_var = scale ** 2 * 100.0 / 10.0 ** (snr_db / 10.0) + 2.0 / 12.0
    errors = []
    for index in range(12):
        theta = math.radians((-50, -20, 0, 20, 50)[index % 5])
        ant_sel = index % 2
        stream, sfd = aoa_frame_record(frame, theta, ant_sel, snr_db=snr_db, rng=rng,
                                       scale=scale)
        result, other, other_energy, (port0, port1) = correlate_ports(stream, sfd, frame, ant_sel)
        assert aoa.other_ok(other, other_energy, result.peak_lag, 128)
        fields = aoa.aoa_result(port0, port1)
        sigma = angle_sigma(pdoa_sigma(port0, port1, noise_var, 2 * 2048), theta)
        error = fields.angle - aoa.angle_units(theta)
        assert abs(error) <= 5 * sigma + angle_bound(theta, raw_bound(port0, port1))
        errors.append(error / sigma)
    # 12 unit normals give an RMS in 0.5 to 1.66 with 99.9 % probability
    assert 0.4 < math.sqrt(np.mean(np.square(errors))) < 1.8


def test_calibration_run_removes_an_rf_offset():
    # Eight frames from broadside give MEAN within 5 sigma of the mean of 8
    # PDoA values of the port offset. A frame at 35 degrees calibrated with
    # it then errs by its own noise and the calibration's, and without the
    # calibration by the whole offset.
    n_seg = 4
    frame = transmit_sts(KEY, 5, 16, n_seg)
    rng = np.random.default_rng(77)
    rf_offset = 2.2
    scale = 3.0
    noise_var = scale ** 2 * 100.0 + 2.0 / 12.0
    run = aoa.CalibrationRun()
    run.start(log2n=3, load=True)
    done = None
    sigmas = []
    for _ in range(8):
        stream, sfd = aoa_frame_record(frame, 0.0, 0, rf_phases=(0.0, rf_offset), snr_db=0.0,
                                       rng=rng, scale=scale)
        _, _, _, (port0, port1) = correlate_ports(stream, sfd, frame, 0)
        sigmas.append(pdoa_sigma(port0, port1, noise_var, 2 * 2048))
        done = run.add(aoa.aoa_result(port0, port1).raw) or done
    assert done is not None and not run.busy
    cal_sigma = aoa.angle_units(math.sqrt(np.mean(np.square(sigmas)) / 8))
    cal_bound = 5 * cal_sigma + ROTATION_BOUND + aoa.angle_units(PHASOR_LENGTH_ERROR) \
        + vector_bound(math.hypot(done.sum_re, done.sum_im)) + max(
            raw_bound(port0, port1), 0)
    assert abs(cycle_error(done.mean, aoa.angle_units(rf_offset))) <= cal_bound
    assert done.coherence == 255

    theta = math.radians(35)
    stream, sfd = aoa_frame_record(frame, theta, 1, rf_phases=(0.0, rf_offset), snr_db=0.0,
                                   rng=rng, scale=scale)
    _, _, _, (port0, port1) = correlate_ports(stream, sfd, frame, 1)
    fields = aoa.aoa_result(port0, port1, cal_phase=done.mean)
    own = aoa.angle_units(pdoa_sigma(port0, port1, noise_var, 2 * 2048))
    bound = angle_bound(theta, 5 * own + raw_bound(port0, port1) + cal_bound)
    assert abs(fields.angle - aoa.angle_units(theta)) <= bound
    assert abs(aoa.aoa_result(port0, port1).angle - aoa.angle_units(theta)) > 4 * bound


def test_port_delay_difference_loss():
    # Both ports are read at R's peak lag, so a later or earlier path on O
    # loses magnitude there. Over the sample fractions, the worse direction
    # loses the most for a path on a lag: 1.3 dB for a quarter sample and
    # 3.1 dB for half a sample with the analog path of the model.
    frame = transmit_sts(KEY, 3, 16, 1)
    samples = np.concatenate([np.zeros(RECORD_LEAD), frame.samples])
    sfd = RECORD_LEAD + frame.sfd_offset + 3
    worst = {}
    for fraction in np.arange(8) / 8:
        delay = 3.0 + fraction
        ref, energy = sts_correlate(analog_receive(samples, [Finger(delay, 1.0)]), sfd,
                                    frame.chips, 1)
        peak = sts_first_path(ref, energy).peak_lag - STS_LAGS[0]
        for shift in (0.25, -0.25, 0.5, -0.5):
            other, _ = sts_correlate(analog_receive(samples, [Finger(delay + shift, 1.0)]), sfd,
                                     frame.chips, 1)
            loss = -20 * math.log10(abs(other[peak]) / abs(ref[peak]))
            worst[abs(shift)] = max(worst.get(abs(shift), (-99, 0)), (loss, fraction))
    assert 1.2 <= worst[0.25][0] <= 1.4 and worst[0.25][1] == 0
    assert 3.0 <= worst[0.5][0] <= 3.2 and worst[0.5][1] == 0


@pytest.mark.parametrize("n_seg", [2, 4])
def test_residual_carrier_offset(n_seg):
    # 1.8 kHz turns the 5,120 samples between the O and R segments of two
    # segments into 605 units of PDoA, with the sign of the frame's port.
    # Four segments cancel it. The budget of the top-level checks allows
    # 605 and 0 with 16 units for the CORDIC table, which bounds the rest.
    step = 2 * math.pi * 1800.0 / 998.4e6
    frame = transmit_sts(KEY, 9, 16, n_seg)
    samples = np.concatenate([np.zeros(RECORD_LEAD), frame.samples])
    sfd = RECORD_LEAD + frame.sfd_offset + 3
    budget = aoa.angle_units(step * framing.STS_SEGMENT_SAMPLES) if n_seg == 2 else 0.0
    assert n_seg == 4 or round(budget) == 605
    for ant_sel in (0, 1):
        for degrees in (0, 30):
            theta = math.radians(degrees)
            port0, port1 = two_port_receive(samples, [AoaPath(3.4, 1.0, theta)], step=step)
            ports = aoa.segment_ports(n_seg, True, ant_sel)
            schedule = switch_schedule(len(port0), sfd, n_seg, ant_sel, ports, latency=23)
            stream = switch_ports(port0, port1, schedule, settle=50)
            _, _, _, (lag0, lag1) = correlate_ports(stream, sfd, frame, ant_sel)
            bias = (aoa.angle_units(np.angle(lag1 * np.conj(lag0)))
                    - aoa.angle_units(aoa.geometric_pdoa(theta, HALF_WAVE)))
            expected = budget if ant_sel else -budget
            assert abs(bias - expected) <= 16, (ant_sel, degrees, bias)
